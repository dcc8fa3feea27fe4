# =============================================================================
# ports.py : APB strobes and errors, reset values, AXI port rules
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes

ALL_ONES   = spec.WORD_MASK
QUEUE      = 3
BAD_QUEUE  = 9
FREE_MOD   = 40
PARTIAL    = (0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x5, 0xA, 0x7, 0xE, 0xD, 0xB)

RW_GLOBALS = (spec.REG_CTRL, spec.REG_RETRY_LIMIT, spec.REG_WDOG_DEFAULT, spec.REG_DRAIN_TIMEOUT,
              spec.REG_STARVE_LIMIT, spec.REG_SCRUB_INTERVAL, spec.REG_IRQ_ENABLE,
              spec.REG_SEED_ADDR)
RO_GLOBALS = (spec.REG_ID, spec.REG_STATUS, spec.REG_FAULT_COUNT) + tuple(
    spec.REG_FAULT_REC0 + 4 * word for word in range(5))
WO_GLOBALS = (spec.REG_FAULT_POP, spec.REG_SEED_DATA)
RING_SETUP = (spec.Q_DR_BASE_LO, spec.Q_DR_BASE_HI, spec.Q_DR_SIZE_LOG, spec.Q_CR_BASE_LO,
              spec.Q_CR_BASE_HI, spec.Q_CR_SIZE_LOG)
QUEUE_RO   = (spec.Q_DR_HEAD, spec.Q_CR_TAIL, spec.Q_STATUS)
MOD_REGS   = (spec.MOD_Q, spec.MOD_MU_LO, spec.MOD_MU_HI, spec.MOD_CFG)

# holes of the global block, the space past the queues and the moduli, and
# the holes at the end of every queue block
UNMAPPED = (0x02C, 0x05C, 0x068, 0x06C, 0x080, 0x0C0, 0x0FC, 0x500, 0x800, 0xFFC,
            spec.mod_reg(spec.NUM_MODULI, spec.MOD_Q), spec.mod_reg(spec.NUM_MODULI, spec.MOD_CFG),
            0x1400, 0x2000, 0x8000, 0xFFFC)
QUEUE_HOLES = (0x30, 0x34, 0x38, 0x3C)

# bursts queued between AW and the last W beat of a port
AW_QUEUE = 7

# reset pulse in cycles, and reads outstanding when it falls
RESET_HOLD  = 5
RESET_READS = 4


def queue_reg(offset, queue=QUEUE):
    return spec.queue_reg(queue, offset)


def reset_value(addr):
    return spec.RESET_VALUES.get(addr, 0)


def global_reads(script, defined_only=False):
    """Every global register but STATUS against its reset value."""
    for addr in RW_GLOBALS + RO_GLOBALS + WO_GLOBALS + (spec.REG_IRQ_STATUS,
                                                        spec.REG_QUEUE_FAILED,
                                                        spec.REG_ECC_CORR, spec.REG_ECC_UNCORR,
                                                        spec.REG_JOB_ERR, spec.REG_RETRIES):
        if addr == spec.REG_STATUS:
            continue
        script.rd(addr, reset_value(addr))


def queue_reads(script):
    for queue in range(spec.NUM_QUEUES):
        for offset in sorted(spec.Q_DEFINED_BITS):
            script.rd(spec.queue_reg(queue, offset), 0)


# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

def strobe_rw_program(script, case, out):
    """Every write is a full word whatever PSTRB holds."""
    script.poll(spec.REG_STATUS, spec.STATUS_CLEAR_DONE, spec.STATUS_CLEAR_DONE)
    rng = case.rng

    for addr in RW_GLOBALS:
        bits = spec.DEFINED_BITS[addr]
        for strb in PARTIAL[:6]:
            value = int(rng.integers(0, 1 << 32))
            script.add("wrs", addr, value, strb)
            script.rd(addr, value & bits)
        script.add("wrs", addr, reset_value(addr), 0x1)
        script.rd(addr, reset_value(addr))

    # ring registers of a disabled, empty queue, then ENABLE itself
    for offset in RING_SETUP + (spec.Q_DR_TAIL, spec.Q_CR_HEAD):
        bits = spec.Q_DEFINED_BITS[offset]
        for strb in PARTIAL[6:]:
            value = int(rng.integers(0, 1 << 32))
            script.add("wrs", queue_reg(offset), value, strb)
            script.rd(queue_reg(offset), value & bits)
    for offset in (spec.Q_DR_SIZE_LOG, spec.Q_CR_SIZE_LOG):
        script.add("wrs", queue_reg(offset), 0, 0x0)
    for offset in (spec.Q_DR_HEAD, spec.Q_DR_TAIL, spec.Q_CR_HEAD, spec.Q_CR_TAIL):
        script.rd(queue_reg(offset), 0)
    script.add("wrs", queue_reg(spec.Q_CTRL), spec.Q_CTRL_ENABLE, 0x2)
    script.rd(queue_reg(spec.Q_CTRL), spec.Q_CTRL_ENABLE)
    script.add("wrs", queue_reg(spec.Q_CTRL), 0, 0x1)
    script.add("wrs", queue_reg(spec.Q_CTRL), 0xFFFF_FF00, 0x1)
    script.rd(queue_reg(spec.Q_CTRL), 0)
    for offset in RING_SETUP:
        script.add("wrs", queue_reg(offset), 0, 0x8)
        script.rd(queue_reg(offset), 0)

    # a modulus entry that no job uses
    for offset in MOD_REGS:
        bits = spec.MOD_DEFINED_BITS[offset]
        for strb in PARTIAL[:4]:
            value = int(rng.integers(0, 1 << 32))
            script.add("wrs", spec.mod_reg(FREE_MOD, offset), value, strb)
            script.rd(spec.mod_reg(FREE_MOD, offset), value & bits)
    script.add("wrs", spec.mod_reg(FREE_MOD, spec.MOD_CFG), 0, 0x2)
    script.rd(spec.mod_reg(FREE_MOD, spec.MOD_CFG), 0, spec.MOD_CFG_VALID)

    emit.standard_program(script, case, out)


def strobe_ro_program(script, case, out):
    """Writes to read-only registers are refused whatever PSTRB holds. The
    queue pointers, STATUS and the fault record are not zero when written."""
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("cpl")
    script.add("idle", 200)

    script.rd(spec.REG_FAULT_COUNT, len(out.faults))
    for index, addr in enumerate(RO_GLOBALS):
        script.add("wres", addr, ALL_ONES, PARTIAL[index % len(PARTIAL)])
        script.add("wres", addr, 0, 0xF)
    script.rd(spec.REG_ID, spec.ID_VALUE)
    script.rd(spec.REG_FAULT_COUNT, len(out.faults))
    for queue in case.queues.values():
        for index, offset in enumerate(QUEUE_RO):
            script.add("wres", queue_reg(offset, queue.qid), 0, PARTIAL[index + 1])
            script.add("wres", queue_reg(offset, queue.qid), ALL_ONES, 0x0)
        script.rd(queue_reg(spec.Q_DR_HEAD, queue.qid), out.retired.get(queue.qid, 0))
        script.rd(queue_reg(spec.Q_CR_TAIL, queue.qid), out.retired.get(queue.qid, 0))

    emit.finish(script, case, out)


def strobe_clear_program(script, case, out):
    """W1C, WC and WO registers act on the whole word whatever PSTRB holds. The
    fault records are popped with PSTRB zero."""
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("apb_mode", 0x0, 0)
    emit.finish(script, case, out)
    script.add("apb_mode", 0xF, 0)

    # W1C: the byte holding the bit is never strobed
    failed = out.queue_failed
    script.rd(spec.REG_QUEUE_FAILED, failed)
    script.add("wrs", spec.REG_QUEUE_FAILED, 1 << BAD_QUEUE, 0x1)
    script.rd(spec.REG_QUEUE_FAILED, failed & ~(1 << BAD_QUEUE))
    script.rd(spec.REG_IRQ_STATUS, out.irq_status)
    status = out.irq_status
    for bit, strb in ((1 << BAD_QUEUE, 0xD), (1 << QUEUE, 0xE), (spec.IRQ_FAULT, 0x3)):
        status &= ~bit
        script.add("wrs", spec.REG_IRQ_STATUS, bit, strb)
        script.rd(spec.REG_IRQ_STATUS, status)
    script.add("wrs", spec.REG_IRQ_STATUS, ALL_ONES, 0x0)
    script.rd(spec.REG_IRQ_STATUS, 0)

    # WC: any write clears, with no byte strobed
    for addr, value in ((spec.REG_JOB_ERR, out.job_err), (spec.REG_RETRIES, out.retries)):
        script.rd(addr, value)
        script.add("wrs", addr, 0, 0x0)
        script.rd(addr, 0)


def strobe_random_program(script, case, out):
    """The whole program with a PSTRB drawn for every write."""
    script.add("apb_mode", 0x10, 0)
    emit.standard_program(script, case, out)


def prot_program(script, case, out):
    """The whole program with a PPROT drawn for every access."""
    script.add("apb_mode", 0xF, 0x8)
    emit.standard_program(script, case, out)


def unmapped_program(script, case, out):
    """Unmapped and unaligned addresses answer PSLVERR, read zero and change
    nothing."""
    script.poll(spec.REG_STATUS, spec.STATUS_CLEAR_DONE, spec.STATUS_CLEAR_DONE)
    for index, addr in enumerate(UNMAPPED):
        script.add("rde", addr)
        script.add("wres", addr, ALL_ONES, PARTIAL[index % len(PARTIAL)])
        script.add("wres", addr, ALL_ONES, 0xF)
    for queue in range(spec.NUM_QUEUES):
        for offset in QUEUE_HOLES:
            script.add("rde", spec.queue_reg(queue, offset))
            script.add("wres", spec.queue_reg(queue, offset), ALL_ONES, 0xF)

    # unaligned copies of registers whose writes would show
    unaligned = [addr + 1 + index % 3 for index, addr in enumerate(
        RW_GLOBALS + (spec.REG_IRQ_STATUS, spec.REG_FAULT_POP, spec.REG_SEED_DATA,
                      queue_reg(spec.Q_DR_BASE_LO), queue_reg(spec.Q_DR_TAIL),
                      queue_reg(spec.Q_CR_HEAD), queue_reg(spec.Q_CTRL),
                      spec.mod_reg(FREE_MOD, spec.MOD_Q), spec.mod_reg(FREE_MOD, spec.MOD_CFG)))]
    for addr in unaligned:
        script.add("rde", addr)
        script.add("wres", addr, ALL_ONES, 0xF)
    for addr in RW_GLOBALS:
        script.rd(addr, reset_value(addr))
    for offset in (spec.Q_DR_BASE_LO, spec.Q_DR_TAIL, spec.Q_CR_HEAD, spec.Q_CTRL):
        script.rd(queue_reg(offset), 0)
    script.rd(spec.mod_reg(FREE_MOD, spec.MOD_CFG), 0, spec.MOD_CFG_VALID)

    emit.standard_program(script, case, out)


def refused_program(script, case, out):
    """Ring writes are refused while ENABLE is set and, once it is clear, while
    the queue still holds its job; they are taken again when it has left."""
    emit.setup(script, case)
    queue = case.queues[QUEUE]
    saved = {spec.Q_DR_BASE_LO: queue.dr_base & 0xFFFF_FC00, spec.Q_DR_BASE_HI: queue.dr_base >> 32,
             spec.Q_DR_SIZE_LOG: queue.dr_size_log, spec.Q_CR_BASE_LO: queue.cr_base & 0xFFFF_FFC0,
             spec.Q_CR_BASE_HI: queue.cr_base >> 32, spec.Q_CR_SIZE_LOG: queue.cr_size_log}

    for index, offset in enumerate(RING_SETUP):
        script.add("wres", queue_reg(offset), ALL_ONES, PARTIAL[index])
    emit.doorbells(script, case)
    script.add("pollge", queue_reg(spec.Q_STATUS), 1 << 16, 0x1F0000)
    script.add("wrs", queue_reg(spec.Q_CTRL), 0, 0x2)
    for index, offset in enumerate(RING_SETUP):
        script.add("wres", queue_reg(offset), ALL_ONES, PARTIAL[index + 6])
        script.add("wres", queue_reg(offset), 0, 0xF)
    script.add("rdge", queue_reg(spec.Q_STATUS), 1 << 16, 0x1F0000)
    for offset, value in saved.items():
        script.rd(queue_reg(offset), value)

    emit.finish(script, case, out)

    # the queue is empty and disabled, so the same writes are taken
    for index, offset in enumerate(RING_SETUP):
        script.add("wrs", queue_reg(offset), saved[offset], PARTIAL[index])
    for offset in (spec.Q_DR_HEAD, spec.Q_DR_TAIL, spec.Q_CR_HEAD, spec.Q_CR_TAIL):
        script.rd(queue_reg(offset), 0)


def reset_values_program(script, case, out):
    """Every register after the power-up reset and after a reset that follows
    a run, compared as whole words."""
    # STATUS first, before the clear sweep ends
    script.rd(spec.REG_STATUS, spec.RESET_VALUES.get(spec.REG_STATUS, spec.STATUS_IDLE))
    global_reads(script)
    queue_reads(script)
    for index in range(spec.NUM_MODULI):
        script.rd(spec.mod_reg(index, spec.MOD_CFG), 0, spec.MOD_CFG_VALID)

    # a run that leaves counters, clear bits and a fault record set
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("cpl")
    script.add("idle", 200)
    script.rd(spec.REG_FAULT_COUNT, len(out.faults))
    script.rd(spec.REG_QUEUE_FAILED, out.queue_failed)
    script.rd(spec.REG_RETRIES, out.retries)

    # every read-write register away from its reset value
    rng = case.rng
    for addr in RW_GLOBALS:
        bits = spec.DEFINED_BITS[addr]
        script.wr(addr, (reset_value(addr) ^ bits) | 1)
    for queue in range(spec.NUM_QUEUES):
        if queue in case.queues:
            continue
        for offset in RING_SETUP + (spec.Q_DR_TAIL, spec.Q_CR_HEAD):
            bits = spec.Q_DEFINED_BITS[offset]
            script.wr(spec.queue_reg(queue, offset), int(rng.integers(1, 1 << 32)) & bits or bits)
    for queue in case.queues:
        script.wr(spec.queue_reg(queue, spec.Q_CR_HEAD), int(rng.integers(1, 1 << 16)))
        script.wr(spec.queue_reg(queue, spec.Q_DR_TAIL), case.queues[queue].tail)
    script.wr(spec.mod_reg(FREE_MOD, spec.MOD_CFG), spec.MOD_CFG_VALID | 0x101F)

    script.add("reset", RESET_HOLD)
    script.rd(spec.REG_STATUS, spec.RESET_VALUES.get(spec.REG_STATUS, spec.STATUS_IDLE))
    global_reads(script)
    queue_reads(script)
    for index in range(spec.NUM_MODULI):
        script.rd(spec.mod_reg(index, spec.MOD_CFG), 0, spec.MOD_CFG_VALID)

    # the same run again to its end
    emit.standard_program(script, case, out)


def ready_program(script, case, out):
    """BREADY and RREADY are high from the second cycle after every internal
    reset: at power-up, and after a reset with reads outstanding."""
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("reset_reads", RESET_READS, RESET_HOLD)
    emit.after_reset(script, case, 0x3F00)
    emit.standard_program(script, case, out)
    script.add("ready_exit_check", 2)


def axi_program(reads, writes, stalls, aw_queue=None):
    def program(script, case, out):
        emit.standard_program(script, case, out)
        script.add("axi_seen", reads, writes, stalls)
        if aw_queue is not None:
            script.add("aw_queue_check", aw_queue)
    return program


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def ntt_job(queue, src, dst, log_n=12):
    count = src.count
    job = queue.job(log_n=log_n, region_slots=3 * count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    transform = job.ntt(count, src.mods[0], 0, count, 2 * count, producer=load)
    job.store(dst, slot=count, producer=transform)
    return job


def copy_job(queue, src, dst):
    count = src.count
    job = queue.job(log_n=src.log_n, region_slots=count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load)
    return job


def mixed_jobs(case, retried=True):
    """A good job, a retried job, a rejected job and a job that faults, so
    every clearing register and the fault queue hold something. A case that
    runs its jobs twice leaves out the single read error, which only the first
    run would see."""
    good = case.queue(QUEUE, dr_size_log=2, cr_size_log=2)
    ntt_job(good, case.limbs(12, [0]), case.out_limbs(12, [0]))
    src = case.limbs(12, [1])
    ntt_job(good, src, case.out_limbs(12, [1]))
    if retried:
        case.read_error(src.limb_addr(0) + 2 * spec.BURST_BYTES, spec.RESP_SLVERR, 1)

    bad = case.queue(BAD_QUEUE, dr_size_log=1, cr_size_log=1)
    rejected = ntt_job(bad, case.limbs(12, [2]), case.out_limbs(12, [2]))
    rejected.log_n = 11

    faulty = case.queue(12, dr_size_log=1, cr_size_log=1)
    src = case.limbs(12, [2])
    ntt_job(faulty, src, case.out_limbs(12, [2]))
    case.read_error(src.limb_addr(0) + 5 * spec.BURST_BYTES, spec.RESP_DECERR, 0)


def build(variant, seed):
    case = Case("ports:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(12, 4)):
        case.modulus(index, q)

    if variant in ("strobe_rw", "strobe_random", "pprot", "unmapped"):
        queue = case.queue(QUEUE if variant != "strobe_rw" else 5, dr_size_log=1, cr_size_log=1)
        ntt_job(queue, case.limbs(12, [0, 1]), case.out_limbs(12, [0, 1]))
        case.program = {"strobe_rw": strobe_rw_program, "strobe_random": strobe_random_program,
                        "pprot": prot_program, "unmapped": unmapped_program}[variant]

    elif variant in ("strobe_ro", "strobe_clear", "reset_values"):
        mixed_jobs(case, retried=variant != "reset_values")
        case.program = {"strobe_ro": strobe_ro_program, "strobe_clear": strobe_clear_program,
                        "reset_values": reset_values_program}[variant]

    elif variant == "refused":
        # the load is held so the job stays in the table after ENABLE falls
        queue = case.queue(QUEUE, dr_size_log=1, cr_size_log=1)
        src = case.limbs(12, [0])
        ntt_job(queue, src, case.out_limbs(12, [0]))
        case.hold_r(src.limb_addr(0), 3000)
        case.program = refused_program

    elif variant == "ready_after_reset":
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        ntt_job(queue, case.limbs(12, [0, 1, 2, 3]), case.out_limbs(12, [0, 1, 2, 3]))
        case.program = ready_program

    elif variant == "ids":
        # long fixed latencies and no backpressure fill the trackers
        case.read_latency = (200, 200)
        case.write_latency = (600, 800)
        case.backpressure = (0, 0, 0, 0, 0)
        for index, q in enumerate(ntt_primes(14, 4)):
            case.modulus(4 + index, q)
        mods = [4, 5, 6, 7]
        queue = case.queue(0, dr_size_log=1, cr_size_log=1)
        copy_job(queue, case.limbs(14, mods), case.out_limbs(14, mods))
        case.program = axi_program(60, 40, 0)

    elif variant == "stalls":
        case.backpressure = (85, 60, 85, 85, 60)
        queue = case.queue(0, dr_size_log=1, cr_size_log=1)
        ntt_job(queue, case.limbs(12, [0, 1, 2]), case.out_limbs(12, [0, 1, 2]))
        queue2 = case.queue(7, dr_size_log=1, cr_size_log=1)
        copy_job(queue2, case.limbs(12, [3, 2]), case.out_limbs(12, [3, 2]))
        case.program = axi_program(1, 1, 100, AW_QUEUE)

    elif variant == "traffic":
        # several queues of loads, transforms and stores at 2^13, with a
        # read error and a write error that abort jobs in mid-burst
        for index, q in enumerate(ntt_primes(13, 4)):
            case.modulus(4 + index, q)
        sources = []
        results = []
        for qid in (1, 6, 11):
            queue = case.queue(qid, dr_size_log=2, cr_size_log=2)
            for first in (4, 6):
                src = case.limbs(13, [first, first + 1])
                dst = case.out_limbs(13, [first, first + 1])
                ntt_job(queue, src, dst, log_n=13)
                sources.append(src)
                results.append(dst)
        case.read_error(sources[2].limb_addr(1) + 3 * spec.BURST_BYTES, spec.RESP_SLVERR, 1)
        case.write_error(results[5].limb_addr(0) + 6 * spec.BURST_BYTES, spec.RESP_SLVERR, 1)
        case.program = axi_program(8, 8, 50)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
