# =============================================================================
# errors.py : injected memory errors, run-time checks and retries
# =============================================================================

from vzmodel import Case
from vzmodel import aut
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import Quad, ntt_primes, trailer_words
from vzmodel.engine import Abort

# cycles the transform result sum is held at zero, within one last pass at 2^12
SUM_FORCE_CYCLES = 8


def ntt_job(queue, src, dst, log_n=12, **kwargs):
    count = src.count
    job = queue.job(log_n=log_n, region_slots=3 * count, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    transform = job.ntt(count, src.mods[0], 0, count, 2 * count, producer=load)
    job.store(dst, slot=count, producer=transform)
    return job


def checksum_flip(case, src, limb, word_index):
    """Flip a low bit of a data word that stays below q, so only the checksum sees it."""
    q = case.moduli[src.mods[limb]].q
    value = int(src.data[limb][word_index])
    bit = next(bit for bit in range(4, 32) if value ^ (1 << bit) < q)
    addr = src.limb_addr(limb) + 4 * word_index
    case.flip(addr, (addr % 64) // 4, bit, 0)
    return case.injections[-1]


def build(variant, seed):
    if variant.startswith("detail_"):
        # a case above whose records also compare DETAIL
        case = build(variant[len("detail_"):], seed)
        case.name = "errors:%s" % variant
        case.check_detail = True
        for queue in case.queues.values():
            for job in queue.jobs:
                job.check_detail = True
        return case

    case = Case("errors:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(12, 3)):
        case.modulus(index, q)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    src = case.limbs(12, [0, 1, 2])
    dst = case.out_limbs(12, [0, 1, 2])
    n = 1 << 12

    if variant in ("flip_once", "flip_persist"):
        ntt_job(queue, src, dst)
        flip = checksum_flip(case, src, 1, 1234)
        flip.count = 1 if variant == "flip_once" else 0

    elif variant == "flip_trailer":
        ntt_job(queue, src, dst)
        case.flip(src.limb_addr(2) + 4 * n, 0, 7, 1)

    elif variant in ("slverr_last_once", "slverr_last_persist"):
        # last beat of the last data burst of the last limb
        ntt_job(queue, src, dst)
        last = src.limb_addr(2) + 4 * n - spec.BEAT_BYTES
        case.read_error(last, spec.RESP_SLVERR, 1 if variant.endswith("once") else 0)

    elif variant == "decerr_data":
        ntt_job(queue, src, dst)
        case.read_error(src.limb_addr(0) + 5 * spec.BURST_BYTES, spec.RESP_DECERR, 1)

    elif variant == "bresp_slverr":
        # B error on the trailer write of the last limb
        ntt_job(queue, src, dst)
        case.write_error(dst.limb_addr(2) + 4 * n, spec.RESP_SLVERR, 1)

    elif variant == "bresp_decerr_persist":
        ntt_job(queue, src, dst)
        case.write_error(dst.limb_addr(1) + 3 * spec.BURST_BYTES, spec.RESP_DECERR, 0)

    elif variant == "window":
        # the STORE runs one limb past the window
        job = queue.job(log_n=12, region_slots=9, window=(dst.addr, dst.kib - 17))
        load = job.load(src, slot=0)
        transform = job.ntt(3, 0, 0, 3, 6, producer=load)
        job.store(dst, slot=3, producer=transform)

    elif variant == "extent":
        # the extent ends one burst before the last limb's trailer
        job = queue.job(log_n=12, region_slots=9, window=Case.window_of(dst))
        load = job.load(src, slot=0, extent=(src.addr, src.kib - 1))
        transform = job.ntt(3, 0, 0, 3, 6, producer=load)
        job.store(dst, slot=3, producer=transform)

    elif variant == "region":
        # the third limb lands one slot past the region
        job = queue.job(log_n=12, region_slots=9, window=Case.window_of(dst))
        reg = Quad(base=7 * 16, index=0, incr=16)
        job.load(src, reg=reg)
        transform = job.ntt(3, 0, 0, 3, 6, barrier=True)
        job.store(dst, slot=3, producer=transform)

    elif variant == "trailer":
        ntt_job(queue, src, dst)
        # trailer of limb 1 names modulus 2
        word = int(case.mem.read(src.limb_addr(1) + 4 * n + 4, 1)[0])
        case.mem.write(src.limb_addr(1) + 4 * n + 4, [(word & ~0x3F) | 2])

    elif variant == "range":
        ntt_job(queue, src, dst)
        # a word equal to q adds nothing to the checksum, so only the range check fails
        q = case.moduli[0].q
        src.data[0][77] = q
        case.mem.write(src.limb_addr(0), src.data[0])
        case.mem.write(src.limb_addr(0) + 4 * n, trailer_words(src.data[0], q, 0, 12))

    elif variant == "watchdog":
        # a budget of one cycle; the next job must still run
        ntt_job(queue, src, dst, wdog_budget=1)
        queue.jobs[0].forced_abort = Abort(spec.CAUSE_WATCHDOG)
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))

    elif variant == "retry_limit":
        # RETRY_LIMIT 0: the first abort is final
        case.retry_limit = 0
        case.write_retry_limit = True
        ntt_job(queue, src, dst)
        checksum_flip(case, src, 0, 9).count = 1

    elif variant == "mixed":
        # a fault, a retried job and a clean job in three queues at once
        ntt_job(queue, src, dst)
        checksum_flip(case, src, 2, 4000).count = 0
        queue2 = case.queue(2, dr_size_log=2, cr_size_log=2)
        src2 = case.limbs(12, [0, 1])
        dst2 = case.out_limbs(12, [0, 1])
        ntt_job(queue2, src2, dst2)
        case.read_error(src2.limb_addr(1) + 2 * spec.BURST_BYTES + 3 * spec.BEAT_BYTES,
                        spec.RESP_SLVERR, 1)
        queue3 = case.queue(9, dr_size_log=2, cr_size_log=2)
        src3 = case.limbs(12, [2])
        dst3 = case.out_limbs(12, [2])
        ntt_job(queue3, src3, dst3)
        ntt_job(queue3, case.limbs(12, [2]), case.out_limbs(12, [2]), wait_prev=True)

    elif variant == "desc_decerr_once":
        ntt_job(queue, src, dst)
        case.read_error(queue.dr_base, spec.RESP_DECERR, 1)

    elif variant == "desc_flip_once":
        ntt_job(queue, src, dst)
        case.flip(queue.dr_base + 2 * spec.BEAT_BYTES, 3, 17, 1)

    elif variant == "desc_decerr_stop":
        # every fetch of descriptor 1 fails until software clears the stop
        ntt_job(queue, src, dst)
        second = case.limbs(12, [0])
        ntt_job(queue, second, case.out_limbs(12, [0]))
        case.read_error(queue.dr_base + spec.BURST_BYTES + 3 * spec.BEAT_BYTES, spec.RESP_DECERR,
                        case.retry_limit + 1)
        queue.clear_stops = 1
        case.program = stop_then_clear(spec.CAUSE_DESC_READ)

    elif variant == "cpl_write_once":
        ntt_job(queue, src, dst)
        case.write_error(queue.cr_base, spec.RESP_SLVERR, 1)

    elif variant == "cpl_write_stop":
        # the second completion write fails until software clears the stop
        ntt_job(queue, src, dst)
        ntt_job(queue, case.limbs(12, [2]), case.out_limbs(12, [2]))
        case.write_error(queue.cr_base + spec.BEAT_BYTES, spec.RESP_DECERR, case.retry_limit + 1)
        queue.clear_stops = 1
        case.program = stop_then_clear(spec.CAUSE_CPL_WRITE)

    elif variant == "desc_checksum_stop":
        # queue 0 stops for good on a bad checksum while queue 5 goes on
        bad = ntt_job(queue, src, dst)
        bad.bad_checksum = True
        queue5 = case.queue(5, dr_size_log=2, cr_size_log=2)
        ntt_job(queue5, case.limbs(12, [1]), case.out_limbs(12, [1]))

    elif variant in ("exokay_read", "exokay_write"):
        # EXOKAY is taken as SLVERR
        ntt_job(queue, src, dst)
        if variant == "exokay_read":
            case.read_error(src.limb_addr(1) + 7 * spec.BURST_BYTES, 1, 0)
        else:
            case.write_error(dst.limb_addr(1), 1, 0)

    elif variant == "extent_top":
        # the trailer of a limb placed just below 2^48 lies past the end of memory
        top = (1 << 48) - 4 * n
        high = case.limbs(12, [0], addr=top, trailer=False)
        job = queue.job(log_n=12, region_slots=3, window=Case.window_of(dst))
        load = job.load(high, slot=0, extent=(top, 17))
        transform = job.ntt(1, 0, 0, 1, 2, producer=load)
        job.store(dst, slot=1, count=1, producer=transform)

    elif variant == "lc2_write_retry":
        # RETRY_LIMIT 1; the first B fails in both attempts, the second B of
        # the first attempt is held past the retry decision and fails too
        case.retry_limit = 1
        case.write_retry_limit = True
        ntt_job(queue, src, dst)
        case.write_error(dst.limb_addr(0), spec.RESP_SLVERR, 2)
        case.hold_b(dst.limb_addr(0) + spec.BURST_BYTES, 600)
        case.write_error(dst.limb_addr(0) + spec.BURST_BYTES, spec.RESP_SLVERR, 1)

    elif variant == "lc4_cpl_order":
        # RETRY_LIMIT 1; two jobs finish together and the first record fails twice
        case.retry_limit = 1
        case.write_retry_limit = True
        ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))
        case.hold_b(queue.cr_base, 500)
        case.write_error(queue.cr_base, spec.RESP_SLVERR, 2)
        queue.clear_stops = 1
        case.program = stop_then_clear(spec.CAUSE_CPL_WRITE)

    elif variant == "lc8_awready_hold":
        # AWREADY low for 100 cycles on the last AW of the job, then SLVERR on its B
        ntt_job(queue, src, dst)
        last = dst.limb_addr(2) + 4 * n
        case.hold_aw(last, 100)
        case.write_error(last, spec.RESP_SLVERR, 1)

    elif variant == "drain_timeout":
        # a B error aborts the job while another B of it is held past DRAIN_TIMEOUT
        case.registers = [(spec.REG_DRAIN_TIMEOUT, 1000)]
        job = ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        out = job_store_target(case, job)
        case.hold_b(out, 400)
        case.write_error(out, spec.RESP_SLVERR, 1)
        case.hold_b(out + spec.BURST_BYTES, 8000)
        job.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, final=True,
                                 reason=spec.CAUSE_WRITE_SLVERR)
        case.idle_wait = 20000
        case.program = quarantine_program(0, out + spec.BURST_BYTES, alone=True)

    elif variant == "b_withheld":
        # the last B of a job never returns in time: watchdog, then drain timeout,
        # while another queue keeps completing
        case.registers = [(spec.REG_DRAIN_TIMEOUT, 1000)]
        job = ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]), wdog_budget=3000)
        last = job_store_target(case, job) + 4 * n
        case.hold_b(last, 20000)
        job.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, final=True, reason=spec.CAUSE_WATCHDOG)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        for mod in (0, 1, 2):
            ntt_job(other, case.limbs(12, [mod]), case.out_limbs(12, [mod]))
        case.idle_wait = 40000
        case.timeout = 300_000
        case.program = quarantine_program(0, last)

    elif variant == "store_not_stalled":
        # a retry waits for a held B of its own aborted attempt; another queue's
        # STORE completes meanwhile
        job = ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        out = job_store_target(case, job)
        case.write_error(out, spec.RESP_SLVERR, 1)
        case.hold_b(out + spec.BURST_BYTES, 8000)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        ntt_job(other, case.limbs(12, [1]), case.out_limbs(12, [1]))
        case.timeout = 300_000
        case.program = other_first_program(1, out + spec.BURST_BYTES)

    elif variant == "region_neighbour":
        # a LOAD whose region quad runs from the job's last slot into the next
        # page, where the job of queue 1 keeps its data through four transforms
        job = queue.job(log_n=12, region_slots=3, window=Case.window_of(dst))
        job.load(src, slot=0, count=2)
        reg = Quad(base=2 * 16 + 8, index=0, incr=1)
        job.load(src, first=2, count=1, granule=1, reg=reg, barrier=True)
        neighbour = case.queue(1, dr_size_log=2, cr_size_log=2)
        kept = case.limbs(12, [1])
        kept_out = case.out_limbs(12, [1])
        other = neighbour.job(log_n=12, region_slots=3, window=Case.window_of(kept_out))
        step = other.load(kept, slot=0)
        for number in range(4):
            step = other.ntt(1, 1, number % 2, 1 - number % 2, 2, inverse=bool(number % 2),
                             producer=step, sync_whole=True)
        other.store(kept_out, slot=0, producer=step, sync_whole=True)
        case.program = neighbour_program(src)

    elif variant == "ntt_sum":
        # the sum of some result rows of the first attempt's forward transform is
        # lost on its way to the sum check; the retry is clean
        job = ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))
        job.forced_abort = Abort(spec.CAUSE_NTT_SUM, 1, 0, unit=spec.UNIT_NTT)
        job.forced_attempts = 1
        case.program = force_program("sum_force", SUM_FORCE_CYCLES)

    elif variant == "aut_sum":
        # one result row of the first attempt's automorphism is dropped from the
        # output buffer; the retry is clean
        src = case.limbs(12, [2])
        dst = case.out_limbs(12, [2])
        job = queue.job(log_n=12, region_slots=2, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        k = int(case.rng.integers(1, 1 << 12)) * 2 + 1
        step = aut.add(job, 1, 2, 0, 1, k, producer=load)
        job.store(dst, slot=1, producer=step)
        job.forced_abort = Abort(spec.CAUSE_AUT_SUM, 1, 0, unit=spec.UNIT_AUT)
        job.forced_attempts = 1
        case.program = force_program("aut_drop", 1)

    elif variant == "cpl_tail_okay":
        # the first write of the completion record fails and its rewrite is held:
        # the tail stays until the OKAY
        ntt_job(queue, src, dst)
        case.hold_b(queue.cr_base, 500, 2)
        case.write_error(queue.cr_base, spec.RESP_SLVERR, 1)
        case.program = cpl_okay_program(queue.cr_base)

    elif variant == "attempts_saturate":
        # RETRY_LIMIT 15: sixteen attempts, each failing its first LOAD burst,
        # and ATTEMPTS saturates at 15 in both records
        case.retry_limit = 15
        case.write_retry_limit = True
        job = queue.job(log_n=12, region_slots=9, window=Case.window_of(dst))
        load = job.load(src, slot=0, extent=(src.addr + spec.BURST_BYTES, src.kib - 1))
        transform = job.ntt(3, 0, 0, 3, 6, producer=load)
        job.store(dst, slot=3, producer=transform)
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))

    elif variant in ("check_order_range", "check_order_trailer"):
        # several checks of limb 1 fail on every attempt: a word not below q
        # (first variant only), a wrong trailer field and a wrong checksum
        ntt_job(queue, src, dst)
        q = case.moduli[1].q
        data = src.data[1].copy()
        data[300] = q + 5 if variant == "check_order_range" else (int(data[300]) + 1) % q
        case.mem.write(src.limb_addr(1), data)
        word = int(case.mem.read(src.limb_addr(1) + 4 * n + 4, 1)[0])
        if variant == "check_order_range":
            word = (word & ~0x3F) | 2
        else:
            word = (word & ~0x1F00) | (13 << 8)
        case.mem.write(src.limb_addr(1) + 4 * n + 4, [word])

    elif variant == "desc_read_and_checksum":
        # every fetch of descriptor 0 has both a DECERR and a flipped bit: the
        # stop cause is DESC_READ; after CLEAR_STOP the flip alone stops it
        # with DESC_CHECKSUM
        ntt_job(queue, src, dst)
        beat = queue.dr_base + 2 * spec.BEAT_BYTES
        case.flip(beat, 3, 17, 0)
        case.read_error(beat, spec.RESP_DECERR, case.retry_limit + 1)
        queue.clear_stops = 1
        case.program = stop_then_clear(spec.CAUSE_DESC_READ)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case


def force_program(command, amount):
    """Host program: the testbench injects the fault while the first attempt runs."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add(command, amount)
        emit.finish(script, case, out)

    return program


def neighbour_program(src):
    """Queue 0 is admitted first, so queue 1's region follows its own."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", src.addr)
        script.add("doorbell", 1, 1, 1)
        emit.finish(script, case, out)

    return program


def cpl_okay_program(record):
    """CR_TAIL and DR_HEAD stay at zero while either write of the record is
    unacknowledged or failed."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        tail = spec.queue_reg(0, spec.Q_CR_TAIL)
        head = spec.queue_reg(0, spec.Q_DR_HEAD)
        script.add("wait_held", record)
        script.rd(tail, 0, 0xFFFF)
        script.rd(head, 0, 0xFFFF)
        script.add("wait_bdone", record, 1)
        script.add("wait_held", record)
        script.rd(tail, 0, 0xFFFF)
        script.rd(head, 0, 0xFFFF)
        script.add("wait_bdone", record, 2)
        script.poll(tail, 1, 0xFFFF)
        emit.finish(script, case, out)

    return program


def job_store_target(case, job):
    """Memory address of the first burst of the job's STORE."""
    record = job.steps[-1]
    return record[3] | (record[4] << 32)


def quarantine_program(qid, held, alone=False):
    """Host program: the job retires FAULT while its held B keeps the entry
    quarantined. With the job alone in the block, the entry also keeps IDLE low
    and counts in STATUS and in its queue's Q_STATUS."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("cpl")
        script.rd(spec.REG_STATUS, 1 << 16, 0x1F0000)
        if alone:
            script.rd(spec.REG_STATUS, spec.STATUS_CLEAR_DONE | 1 << 8 | 1 << 16, 0x1F3F03)
            script.rd(spec.queue_reg(qid, spec.Q_STATUS), 1 << 16, 0x1FFF01)
        script.add("bheld", held)
        emit.finish(script, case, out)

    return program


def other_first_program(qid, held):
    """Host program: queue qid starts once the B at held is withheld and
    completes before that B returns."""

    def program(script, case, out):
        emit.setup(script, case)
        first = case.queues[0]
        script.wr(spec.queue_reg(0, spec.Q_DR_TAIL), first.tail)
        script.add("wait_held", held)
        script.wr(spec.queue_reg(qid, spec.Q_DR_TAIL), case.queues[qid].tail)
        script.poll(spec.queue_reg(qid, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.add("bheld", held)
        emit.finish(script, case, out)

    return program


def stop_then_clear(cause):
    """Host program: wait for the queue stop, check it, clear it, finish."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        stop = spec.queue_reg(0, spec.Q_STATUS)
        script.poll(stop, 1, 1)
        script.rd(stop, 1 | (cause << 8), 0xFF01)
        script.poll(spec.REG_FAULT_COUNT, 1, 0x3F)
        script.add("faults")
        script.rd(spec.REG_IRQ_STATUS, spec.IRQ_QSTOP, spec.IRQ_QSTOP)
        script.wr(spec.queue_reg(0, spec.Q_CTRL), spec.Q_CTRL_ENABLE | spec.Q_CTRL_CLEAR_STOP)
        script.rd(spec.queue_reg(0, spec.Q_CTRL), spec.Q_CTRL_ENABLE, 0x3)
        emit.finish(script, case, out)

    return program
