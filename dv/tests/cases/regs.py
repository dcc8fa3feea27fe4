# =============================================================================
# regs.py : reset values, access types and clearing of every register
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort
from vzmodel.engine import RecordQueue

ALL_ONES = spec.WORD_MASK
PATTERN  = 0x5A5A_5A5A

RW_GLOBALS = (spec.REG_CTRL, spec.REG_RETRY_LIMIT, spec.REG_WDOG_DEFAULT, spec.REG_DRAIN_TIMEOUT,
              spec.REG_STARVE_LIMIT, spec.REG_SCRUB_INTERVAL, spec.REG_IRQ_ENABLE,
              spec.REG_SEED_ADDR)
COUNTERS = (spec.REG_ECC_CORR, spec.REG_ECC_UNCORR, spec.REG_JOB_ERR, spec.REG_RETRIES)
FAULT_RECS = tuple(spec.REG_FAULT_REC0 + 4 * word for word in range(5))
RING_SETUP = (spec.Q_DR_BASE_LO, spec.Q_DR_BASE_HI, spec.Q_DR_SIZE_LOG, spec.Q_CR_BASE_LO,
              spec.Q_CR_BASE_HI, spec.Q_CR_SIZE_LOG)
QUEUE_RO = (spec.Q_DR_HEAD, spec.Q_CR_TAIL, spec.Q_STATUS)


def reset_value(addr):
    return spec.RESET_VALUES.get(addr, 0)


# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

def reset_program(script, case, out):
    # the first access starts in the first cycle after the internal reset
    script.rd(spec.REG_ID, spec.ID_VALUE)

    # the clear sweep has not finished and the job table is empty
    script.rd(spec.REG_STATUS, spec.STATUS_IDLE, spec.DEFINED_BITS[spec.REG_STATUS])

    # global registers
    for addr, bits in sorted(spec.DEFINED_BITS.items()):
        if addr != spec.REG_STATUS:
            script.rd(addr, reset_value(addr), bits)
    for addr in FAULT_RECS:
        script.rd(addr, 0)

    # every queue and every modulus
    for queue in range(spec.NUM_QUEUES):
        for offset, bits in sorted(spec.Q_DEFINED_BITS.items()):
            script.rd(spec.queue_reg(queue, offset), 0, bits)
    for index in range(spec.NUM_MODULI):
        script.rd(spec.mod_reg(index, spec.MOD_CFG), 0, spec.MOD_CFG_VALID)

    emit.standard_program(script, case, out)


def access_program(script, case, out):
    script.poll(spec.REG_STATUS, spec.STATUS_CLEAR_DONE, spec.STATUS_CLEAR_DONE)

    # read-write globals keep exactly their defined bits
    for addr in RW_GLOBALS:
        bits = spec.DEFINED_BITS[addr]
        for value in (ALL_ONES, PATTERN, 0):
            script.wr(addr, value)
            script.rd(addr, value & bits, bits)
        script.wr(addr, reset_value(addr))

    # read-only globals refuse writes and keep their value
    for addr in (spec.REG_ID, spec.REG_STATUS, spec.REG_FAULT_COUNT) + FAULT_RECS:
        script.add("wre", addr, ALL_ONES)
    script.rd(spec.REG_ID, spec.ID_VALUE)
    script.rd(spec.REG_STATUS, spec.STATUS_CLEAR_DONE | spec.STATUS_IDLE, 0x3F3F03)
    script.rd(spec.REG_FAULT_COUNT, 0)
    for addr in FAULT_RECS:
        script.rd(addr, 0)

    # clearing registers take writes and never set a bit
    for addr in COUNTERS:
        script.wr(addr, ALL_ONES)
        script.rd(addr, 0)
    script.wr(spec.REG_IRQ_STATUS, ALL_ONES)
    script.rd(spec.REG_IRQ_STATUS, 0)
    script.wr(spec.REG_QUEUE_FAILED, ALL_ONES)
    script.rd(spec.REG_QUEUE_FAILED, 0)

    # write-only registers read zero; a pop of the empty record queue is harmless
    script.rd(spec.REG_FAULT_POP, 0)
    script.rd(spec.REG_SEED_DATA, 0)
    script.wr(spec.REG_FAULT_POP, ALL_ONES)
    script.rd(spec.REG_FAULT_COUNT, 0)

    # addresses that are not word aligned are unmapped
    for addr in (spec.REG_CTRL + 1, spec.REG_CTRL + 2, spec.REG_CTRL + 3):
        script.add("rde", addr)
        script.add("wre", addr, ALL_ONES)
    script.rd(spec.REG_CTRL, 0)

    # queue registers of every queue
    for queue in range(spec.NUM_QUEUES):
        reg = lambda offset: spec.queue_reg(queue, offset)
        bits = spec.Q_DEFINED_BITS
        for offset in RING_SETUP:
            script.wr(reg(offset), ALL_ONES)
        script.rd(reg(spec.Q_DR_BASE_LO), bits[spec.Q_DR_BASE_LO])
        script.rd(reg(spec.Q_CR_BASE_LO), bits[spec.Q_CR_BASE_LO])
        for offset in (spec.Q_DR_BASE_HI, spec.Q_DR_SIZE_LOG, spec.Q_CR_BASE_HI, spec.Q_CR_SIZE_LOG):
            script.rd(reg(offset), bits[offset], bits[offset])
        script.wr(reg(spec.Q_DR_TAIL), ALL_ONES)
        script.rd(reg(spec.Q_DR_TAIL), 0xFFFF, 0xFFFF)
        script.wr(reg(spec.Q_CR_HEAD), ALL_ONES)
        script.rd(reg(spec.Q_CR_HEAD), 0xFFFF, 0xFFFF)
        script.wr(reg(spec.Q_DR_SIZE_LOG), 0)
        script.wr(reg(spec.Q_CR_SIZE_LOG), 0)
        for offset in (spec.Q_DR_TAIL, spec.Q_DR_HEAD, spec.Q_CR_HEAD, spec.Q_CR_TAIL):
            script.rd(reg(offset), 0, 0xFFFF)
        for offset in QUEUE_RO:
            script.add("wre", reg(offset), ALL_ONES)
            script.rd(reg(offset), 0, bits[offset])

        # enabled with nothing pending: ring writes are refused
        script.wr(reg(spec.Q_CTRL), ALL_ONES)
        script.rd(reg(spec.Q_CTRL), spec.Q_CTRL_ENABLE, bits[spec.Q_CTRL])
        for offset in RING_SETUP:
            script.add("wre", reg(offset), 0)
        script.rd(reg(spec.Q_DR_BASE_LO), bits[spec.Q_DR_BASE_LO])
        script.rd(reg(spec.Q_CR_SIZE_LOG), 0, bits[spec.Q_CR_SIZE_LOG])
        script.wr(reg(spec.Q_CTRL), 0)
        script.rd(reg(spec.Q_CTRL), 0, bits[spec.Q_CTRL])
        for offset in RING_SETUP:
            script.wr(reg(offset), 0)
            script.rd(reg(offset), 0, bits[offset])

    # modulus table entries
    for index in range(spec.NUM_MODULI):
        reg = lambda offset: spec.mod_reg(index, offset)
        for value in (ALL_ONES, PATTERN):
            for offset, bits in sorted(spec.MOD_DEFINED_BITS.items()):
                script.wr(reg(offset), value)
            for offset, bits in sorted(spec.MOD_DEFINED_BITS.items()):
                script.rd(reg(offset), value & bits, bits)
        script.wr(reg(spec.MOD_CFG), 0)
        script.rd(reg(spec.MOD_CFG), 0, spec.MOD_CFG_VALID)

    emit.standard_program(script, case, out)


def clear_program(script, case, out):
    emit.standard_program(script, case, out)

    # IRQ_STATUS and QUEUE_FAILED clear only the bits written as one
    for addr, value, bits in ((spec.REG_IRQ_STATUS, out.irq_status, 0x3FFFF),
                              (spec.REG_QUEUE_FAILED, out.queue_failed, 0xFFFF)):
        lowest = value & -value
        script.rd(addr, value, bits)
        script.wr(addr, 0)
        script.rd(addr, value, bits)
        script.wr(addr, ~value & bits)
        script.rd(addr, value, bits)
        script.wr(addr, lowest)
        script.rd(addr, value & ~lowest, bits)
        script.wr(addr, ALL_ONES)
        script.rd(addr, 0, bits)

    # any write clears a counter, zero included
    script.rd(spec.REG_JOB_ERR, out.job_err)
    script.wr(spec.REG_JOB_ERR, 0)
    script.rd(spec.REG_JOB_ERR, 0)
    script.rd(spec.REG_RETRIES, out.retries)
    script.wr(spec.REG_RETRIES, 1)
    script.rd(spec.REG_RETRIES, 0)

    # the record queue is empty again
    script.rd(spec.REG_FAULT_COUNT, 0)
    script.rd(spec.REG_FAULT_REC0, 0)
    script.wr(spec.REG_FAULT_POP, 0)
    script.rd(spec.REG_FAULT_COUNT, 0)


def reserved_program(script, case, out):
    """Bits outside the defined fields read zero, after writes of all ones."""
    script.poll(spec.REG_STATUS, spec.STATUS_CLEAR_DONE, spec.STATUS_CLEAR_DONE)
    for addr in RW_GLOBALS:
        script.wr(addr, ALL_ONES)
        script.rd(addr, spec.DEFINED_BITS[addr])
        script.wr(addr, reset_value(addr))
    script.rd(spec.REG_STATUS, spec.STATUS_CLEAR_DONE | spec.STATUS_IDLE)
    for addr in COUNTERS + (spec.REG_IRQ_STATUS, spec.REG_QUEUE_FAILED, spec.REG_FAULT_COUNT):
        script.rd(addr, 0)

    reg = lambda offset: spec.queue_reg(11, offset)
    bits = spec.Q_DEFINED_BITS
    for offset in RING_SETUP + (spec.Q_DR_TAIL, spec.Q_CR_HEAD):
        script.wr(reg(offset), ALL_ONES)
    for offset in (spec.Q_DR_BASE_LO, spec.Q_DR_BASE_HI, spec.Q_CR_BASE_LO, spec.Q_CR_BASE_HI):
        script.rd(reg(offset), bits[offset])
    script.wr(reg(spec.Q_DR_SIZE_LOG), ALL_ONES)
    script.wr(reg(spec.Q_CR_SIZE_LOG), ALL_ONES)
    for offset in (spec.Q_DR_SIZE_LOG, spec.Q_CR_SIZE_LOG):
        script.rd(reg(offset), bits[offset])
    for offset in (spec.Q_DR_HEAD, spec.Q_DR_TAIL, spec.Q_CR_HEAD, spec.Q_CR_TAIL, spec.Q_STATUS):
        script.rd(reg(offset), 0)
    script.wr(reg(spec.Q_DR_TAIL), ALL_ONES)
    script.rd(reg(spec.Q_DR_TAIL), bits[spec.Q_DR_TAIL])
    script.wr(reg(spec.Q_CR_HEAD), ALL_ONES)
    script.rd(reg(spec.Q_CR_HEAD), bits[spec.Q_CR_HEAD])
    for offset in RING_SETUP:
        script.wr(reg(offset), 0)
    script.wr(reg(spec.Q_CTRL), ALL_ONES)
    script.rd(reg(spec.Q_CTRL), spec.Q_CTRL_ENABLE)
    script.wr(reg(spec.Q_CTRL), 0)

    mod = lambda offset: spec.mod_reg(40, offset)
    for offset, defined in sorted(spec.MOD_DEFINED_BITS.items()):
        script.wr(mod(offset), ALL_ONES)
        script.rd(mod(offset), defined)
    script.wr(mod(spec.MOD_CFG), 0)
    script.rd(mod(spec.MOD_CFG), 0)

    emit.standard_program(script, case, out)


def irq_program(enabled, masked):
    """Only the `enabled` cause is enabled while the jobs run, so the host's
    wait for the interrupt ends only through it. The causes left set but
    masked then keep irq_o low."""

    def program(script, case, out):
        emit.setup(script, case)
        script.wr(spec.REG_IRQ_ENABLE, enabled)
        emit.doorbells(script, case)
        script.add("cpl")
        script.rd(spec.REG_IRQ_STATUS, out.irq_status & 0x30000, 0x3FFFF)
        script.wr(spec.REG_IRQ_ENABLE, masked | 0xFFFF)
        script.add("irq_low")
        script.wr(spec.REG_IRQ_ENABLE, 0xFFFF)
        emit.finish(script, case, out)

    return program


def overflow_program(script, case, out):
    """Every job has retired before the first record is read, so the queue
    holds 32 records and counts the others as dropped."""
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("cpl")
    script.add("idle", 500)
    script.rd(spec.REG_FAULT_COUNT, spec.FAULT_QUEUE_SIZE | out.faults_dropped << 16)
    emit.finish(script, case, out)


def overflow_irq_program(script, case, out):
    """The first 32 records fill the queue and FAULT is cleared; the records of
    the last two jobs are dropped and set FAULT again."""
    emit.setup(script, case)
    queue = case.queues[2]
    tail = spec.queue_reg(2, spec.Q_DR_TAIL)
    cr_tail = spec.queue_reg(2, spec.Q_CR_TAIL)
    script.wr(tail, spec.FAULT_QUEUE_SIZE)
    script.poll(cr_tail, spec.FAULT_QUEUE_SIZE, 0xFFFF)
    script.add("idle", 500)
    script.rd(spec.REG_FAULT_COUNT, spec.FAULT_QUEUE_SIZE)
    script.wr(spec.REG_IRQ_STATUS, spec.IRQ_FAULT)
    script.rd(spec.REG_IRQ_STATUS, 0, spec.IRQ_FAULT)
    script.wr(tail, queue.tail)
    script.poll(cr_tail, queue.tail, 0xFFFF)
    script.add("idle", 500)
    script.rd(spec.REG_FAULT_COUNT, spec.FAULT_QUEUE_SIZE | out.faults_dropped << 16)
    script.rd(spec.REG_IRQ_STATUS, spec.IRQ_FAULT, spec.IRQ_FAULT)
    emit.finish(script, case, out)


def seed_run_program(first):
    """The seed tables of the last two moduli are written with one SEED_ADDR
    write, which leaves SEED_ADDR at the first address past modulus 59. The
    bits above the field are dropped from the SEED_ADDR write."""

    def program(script, case, out):
        script.poll(spec.REG_STATUS, spec.STATUS_CLEAR_DONE, spec.STATUS_CLEAR_DONE)
        for mod in sorted(case.moduli.values(), key=lambda item: item.index):
            cfg = (mod.k & 0x3F) | ((mod.max_log_n & 0x1F) << 8) | spec.MOD_CFG_VALID
            script.wr(spec.mod_reg(mod.index, spec.MOD_Q), mod.q)
            script.wr(spec.mod_reg(mod.index, spec.MOD_MU_LO), mod.mu & spec.WORD_MASK)
            script.wr(spec.mod_reg(mod.index, spec.MOD_MU_HI), mod.mu >> 32)
            script.wr(spec.mod_reg(mod.index, spec.MOD_CFG), cfg)

        for index in sorted(case.moduli):
            if index < first:
                script.wr(spec.REG_SEED_ADDR, spec.SEED_WORDS * index)
                for word in case.moduli[index].seeds():
                    script.wr(spec.REG_SEED_DATA, word)

        start = spec.SEED_WORDS * first
        script.wr(spec.REG_SEED_ADDR, 0xFFFF_C000 | start)
        script.rd(spec.REG_SEED_ADDR, start)
        for index in range(first, spec.NUM_MODULI):
            for word in case.moduli[index].seeds():
                script.wr(spec.REG_SEED_DATA, word)
        script.rd(spec.REG_SEED_ADDR, spec.SEED_WORDS * spec.NUM_MODULI)

        # the last address of the field
        script.wr(spec.REG_SEED_ADDR, spec.DEFINED_BITS[spec.REG_SEED_ADDR])
        script.rd(spec.REG_SEED_ADDR, spec.DEFINED_BITS[spec.REG_SEED_ADDR])
        script.wr(spec.REG_SEED_ADDR, 0)

        emit.program_queues(script, case)
        emit.doorbells(script, case)
        emit.finish(script, case, out)

    return program


def overflow_pop_program(script, case, out):
    """Each job is rung once the one before has retired, so the records are
    pushed in ring order. The queue keeps the first 32, and every pop shows the
    next one in order."""
    emit.setup(script, case)
    queue = case.queues[2]
    for index in range(queue.tail):
        script.wr(spec.queue_reg(2, spec.Q_DR_TAIL), index + 1)
        script.poll(spec.queue_reg(2, spec.Q_CR_TAIL), index + 1, 0xFFFF)
    script.add("idle", 200)

    dropped = out.faults_dropped << 16
    for index, (words, mask) in enumerate(out.faults_kept):
        script.rd(spec.REG_FAULT_COUNT, dropped | (len(out.faults_kept) - index))
        for word in range(5):
            script.rd(spec.REG_FAULT_REC0 + 4 * word, words[word], mask[word])
        script.wr(spec.REG_FAULT_POP, 0)

    # empty: the records read zero, a pop changes nothing, the drops stay
    script.rd(spec.REG_FAULT_COUNT, dropped)
    for addr in FAULT_RECS:
        script.rd(addr, 0)
    script.wr(spec.REG_FAULT_POP, 0)
    script.rd(spec.REG_FAULT_COUNT, dropped)
    emit.finish(script, case, out)


def meet_irq_program(script, case, out):
    """A read of CR_TAIL in the cycle that the OKAY of record 0 is taken still
    shows the old tail, which places the access phase before that edge. Then
    CPL of the queue is cleared by a write whose access phase is the cycle in
    which the OKAY of record 1 is taken, so the set wins."""
    qid = MEET_QUEUE
    emit.setup(script, case)
    script.wr(spec.REG_IRQ_ENABLE, 1 << qid)
    emit.doorbells(script, case)
    script.add("cpl_meet_rd", qid, 0, spec.queue_reg(qid, spec.Q_CR_TAIL), 0, 0xFFFF, MEET_OKAY)
    script.rd(spec.queue_reg(qid, spec.Q_CR_TAIL), 1, 0xFFFF)
    script.wr(spec.REG_IRQ_STATUS, 1 << qid)
    script.rd(spec.REG_IRQ_STATUS, 0, 1 << qid)
    script.add("cpl_meet", qid, 1, spec.REG_IRQ_STATUS, 1 << qid, 0, MEET_OKAY)
    script.rd(spec.REG_IRQ_STATUS, 1 << qid, 1 << qid)
    script.add("irq_high")
    emit.finish(script, case, out)
    script.wr(spec.REG_IRQ_STATUS, 1 << qid)
    script.rd(spec.REG_IRQ_STATUS, 0, 0x3FFFF)
    script.add("irq_low")


def meet_head_program(script, case, out):
    """The completion ring has one entry. Software reads record 0 while its B
    is held and writes CR_HEAD in the cycle that the OKAY is taken, so the ring
    is not full in the next cycle and record 1 follows without another write."""
    qid = MEET_QUEUE
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("cpl_meet", qid, 0, spec.queue_reg(qid, spec.Q_CR_HEAD), 1, 1, MEET_OKAY)
    script.add("pollt", spec.queue_reg(qid, spec.Q_CR_TAIL), 2, 0xFFFF, 20000)
    script.rd(spec.queue_reg(qid, spec.Q_CR_HEAD), 1, 0xFFFF)
    emit.finish(script, case, out)


def meet_edge_program(script, case, out):
    """CR_TAIL and CPL change at the edge that ends the cycle in which the OKAY
    is taken. A read returns the value of its setup phase, so a read whose
    setup phase is that cycle shows the old value and one a cycle later the
    new value, each on its own record."""
    qid = MEET_QUEUE
    tail = spec.queue_reg(qid, spec.Q_CR_TAIL)
    cpl = 1 << qid
    before = MEET_OKAY + 1
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("cpl_meet_rd", qid, 0, tail, 0, 0xFFFF, before)
    script.add("cpl_meet_rd", qid, 1, tail, 2, 0xFFFF, before + 1)
    script.wr(spec.REG_IRQ_STATUS, cpl)
    script.add("cpl_meet_rd", qid, 2, spec.REG_IRQ_STATUS, 0, cpl, before)
    script.wr(spec.REG_IRQ_STATUS, cpl)
    script.add("cpl_meet_rd", qid, 3, spec.REG_IRQ_STATUS, cpl, cpl, before + 1)
    emit.finish(script, case, out)


def meet_seed_program(script, case, out):
    """Each job reads a seed word with a double error. The first doorbell
    measures when the error reaches the command processor, and each later job
    gets a MOD_CFG write aimed at that cycle. Software writes the word and
    MOD_CFG again before every doorbell."""
    mod = case.moduli[MEET_MOD]
    cfg = (mod.k & 0x3F) | ((mod.max_log_n & 0x1F) << 8) | spec.MOD_CFG_VALID
    address = spec.SEED_WORDS * MEET_MOD + MEET_SEED_WORD
    emit.setup(script, case)
    for index in range(case.queues[0].tail):
        script.wr(spec.REG_SEED_ADDR, address)
        script.wr(spec.REG_SEED_DATA, mod.seeds()[MEET_SEED_WORD])
        script.wr(spec.mod_reg(MEET_MOD, spec.MOD_CFG), cfg)
        script.add("seed_flip", address, SEED_TWO_BITS)
        script.add("seed_meet", 0, index + 1, MEET_MOD, cfg)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), index + 1, 0xFFFF)
    script.add("seed_met")
    emit.finish(script, case, out)


def fault_push_program(gap):
    """The doorbell is followed by back-to-back reads of FAULT_COUNT, the first
    `gap` idle cycles after it, so the two variants read in opposite cycles
    with the same stimulus. FAULT_COUNT must read one from the first cycle in
    which IRQ_STATUS.FAULT is set, which is the cycle before irq_o rises."""

    def program(script, case, out):
        emit.setup(script, case)
        script.wr(spec.REG_IRQ_ENABLE, spec.IRQ_FAULT)
        script.rd(spec.REG_IRQ_STATUS, 0, 0x3FFFF)
        script.rd(spec.REG_FAULT_COUNT, 0)
        queue = case.queues[0]
        script.add("irq_edge_rd", spec.queue_reg(0, spec.Q_DR_TAIL), queue.tail,
                   spec.REG_FAULT_COUNT, 0, 1, gap, EDGE_LIMIT)
        script.rd(spec.REG_IRQ_STATUS, spec.IRQ_FAULT, spec.IRQ_FAULT)
        emit.finish(script, case, out)

    return program


def fault_pop_program(script, case, out):
    """The jobs are rung one at a time, so their records are pushed in ring
    order. Every FAULT_POP write is followed at once by reads of FAULT_COUNT
    and the head record, the first in the next cycle's setup phase. The
    second pop reads FAULT_REC1 first, because the records differ in their
    ring index but not in word 0."""
    emit.setup(script, case)
    script.wr(spec.REG_IRQ_ENABLE, spec.IRQ_FAULT)
    for index in range(case.queues[0].tail):
        script.wr(spec.queue_reg(0, spec.Q_DR_TAIL), index + 1)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), index + 1, 0xFFFF)

    records = out.faults_kept
    script.rd(spec.REG_FAULT_COUNT, len(records))
    for word in range(5):
        script.rd(FAULT_RECS[word], records[0][0][word], records[0][1][word])

    # REC0 alone is defined as zero when the queue is empty
    empty = ([0] * 5, [ALL_ONES, 0, 0, 0, 0])
    for popped in range(1, len(records) + 1):
        words, mask = records[popped] if popped < len(records) else empty
        order = (1, 2, 3, 4, 0) if popped == 2 else (0, 1, 2, 3, 4)
        script.add("chain", 1)
        script.wr(spec.REG_FAULT_POP, 0)
        if popped != 2:
            script.rd(spec.REG_FAULT_COUNT, len(records) - popped)
        for word in order:
            script.rd(FAULT_RECS[word], words[word], mask[word])
        if popped == 2:
            script.rd(spec.REG_FAULT_COUNT, len(records) - popped)
        script.add("chain", 0)
    emit.finish(script, case, out)


# record queue timed on the push ---------------------------------------------

FAULT_COUNT_BITS = spec.DEFINED_BITS[spec.REG_FAULT_COUNT]
FAULT_HELD_BITS  = 0x3F
# word 1 first, because the records of one queue differ in their ring index
# and not in word 0
REC_ORDER = (1, 2, 0, 3, 4)


def pushed_records(out):
    """Every record of the case by queue and ring index."""
    return {(words[0] & 0xF, words[1] & 0xFFFF): (words, mask) for words, mask in out.faults_pushed}


def record_reads(script, fifo, command="rd", head_first=False):
    """FAULT_COUNT and the head record as the rule model holds them, the
    count first unless `head_first`."""
    words, mask = fifo.head()
    reads = [(FAULT_RECS[word], words[word], mask[word]) for word in REC_ORDER]
    count = (spec.REG_FAULT_COUNT, fifo.count(), FAULT_COUNT_BITS)
    reads.insert(1 if head_first else 0, count)
    for addr, value, bits in reads:
        script.add(command, addr, value & bits, bits)


def timed_bell(script, qid, tail, cycles=0):
    """A doorbell of the next fault_meet, `cycles` after the first one."""
    script.add("meet_bell", spec.queue_reg(qid, spec.Q_DR_TAIL), tail, cycles)


def fault_meet(script, offset=0, write=None, kind=0, slot=1):
    """Doorbells, then accesses timed on the first record's push: a write and
    the queued reads, the first with its access phase `offset` cycles after
    the push. A trial of a kind other than 0 may miss its push, and is aimed
    with the lead seen most often."""
    addr, data = write if write else (0, 0)
    script.add("fault_meet", slot, 1 if kind else 0, slot, offset, 1 if write else 0, addr, data,
               1, kind, EDGE_LIMIT)


def clear_fault(script):
    script.wr(spec.REG_IRQ_STATUS, spec.IRQ_FAULT)
    script.add("irq_low")


def alone(script, fifo, record, tail):
    """A job of queue 0 rung on its own and its lead measured, then its
    record read after FAULT is cleared."""
    timed_bell(script, 0, tail)
    fault_meet(script)
    fifo.cycle(record)
    clear_fault(script)
    record_reads(script, fifo)


def timed(script, fifo, record, tail, offset, pop=False, head_first=False):
    """A job of queue 0 whose record is read from the setup phase `offset`
    - 1 cycles after its push, after a FAULT_POP in the cycle of the push if
    `pop`."""
    fifo.cycle(record, pop=pop)
    record_reads(script, fifo, "meet_rd", head_first)
    timed_bell(script, 0, tail)
    fault_meet(script, offset, (spec.REG_FAULT_POP, 0) if pop else None)
    clear_fault(script)


def finish_popped(script, case, out, fifo):
    """Software pops the records while the jobs run and clears FAULT after
    the last, so the drops of the rule model and a clear FAULT replace those
    of a queue left unread."""
    out.faults_dropped = fifo.dropped
    out.irq_status &= ~spec.IRQ_FAULT
    emit.finish(script, case, out)


def pop_reads(script, fifo, times=1):
    """FAULT_POP writes, each followed at once by the reads of the queue."""
    for _ in range(times):
        script.add("chain", 1)
        script.wr(spec.REG_FAULT_POP, 0)
        fifo.cycle(pop=True)
        record_reads(script, fifo)
        script.add("chain", 0)


def push_pop_program(script, case, out):
    """A FAULT_POP whose access phase is the cycle in which a record is
    pushed, first with one record held, then with two. The reads start in
    the next cycle's setup phase, with FAULT_COUNT or with FAULT_REC1."""
    records = pushed_records(out)
    fifo = RecordQueue()
    emit.setup(script, case)
    script.wr(spec.REG_IRQ_ENABLE, spec.IRQ_FAULT)
    alone(script, fifo, records[(0, 0)], 1)
    alone(script, fifo, records[(0, 1)], 2)
    pop_reads(script, fifo)

    # one record held: the record pushed becomes the head
    timed(script, fifo, records[(0, 2)], 3, 0, pop=True)
    timed(script, fifo, records[(0, 3)], 4, 0, pop=True, head_first=True)

    # two records held: the record behind the head moves up
    alone(script, fifo, records[(0, 4)], 5)
    timed(script, fifo, records[(0, 5)], 6, 0, pop=True)
    timed(script, fifo, records[(0, 6)], 7, 0, pop=True, head_first=True)

    pop_reads(script, fifo, len(fifo.records))
    finish_popped(script, case, out, fifo)


def pop_empty_program(script, case, out):
    """Pops of the empty queue change nothing: before any record, after the
    last one is popped, and in the cycle in which a record is pushed into the
    empty queue. The records after them keep count and order, read from the
    setup phase after the push."""
    records = pushed_records(out)
    fifo = RecordQueue()
    emit.setup(script, case)
    script.wr(spec.REG_IRQ_ENABLE, spec.IRQ_FAULT)
    pop_reads(script, fifo, 2)
    alone(script, fifo, records[(0, 0)], 1)
    pop_reads(script, fifo, 3)
    alone(script, fifo, records[(0, 1)], 2)
    pop_reads(script, fifo, 3)

    # the first record after the empty pops
    timed(script, fifo, records[(0, 2)], 3, 2)
    pop_reads(script, fifo, 3)
    timed(script, fifo, records[(0, 3)], 4, 2, head_first=True)
    pop_reads(script, fifo, 3)

    # a pop in the cycle of a push into the empty queue
    timed(script, fifo, records[(0, 4)], 5, 0, pop=True)
    pop_reads(script, fifo, 2)
    timed(script, fifo, records[(0, 5)], 6, 0, pop=True, head_first=True)
    alone(script, fifo, records[(0, 6)], 7)
    pop_reads(script, fifo, 3)
    finish_popped(script, case, out, fifo)


def fill_queue(script, case, fifo, records):
    """32 jobs of queue 0 rung one after another, the last two on their own."""
    size = spec.FAULT_QUEUE_SIZE
    emit.setup(script, case)
    script.wr(spec.REG_IRQ_ENABLE, spec.IRQ_FAULT)
    for index in range(size - 2):
        script.wr(spec.queue_reg(0, spec.Q_DR_TAIL), index + 1)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), index + 1, 0xFFFF)
        fifo.cycle(records[(0, index)])
    clear_fault(script)
    alone(script, fifo, records[(0, size - 2)], size - 1)
    alone(script, fifo, records[(0, size - 1)], size)


def full_drop_program(script, case, out):
    """The queue is filled with 32 records in ring order, and the next two
    records are dropped. Reads of FAULT_COUNT start with the setup phase one
    cycle before the first drop, and with that of the second drop, so the
    count of drops is read in the cycles before and after each."""
    records = pushed_records(out)
    fifo = RecordQueue()
    size = spec.FAULT_QUEUE_SIZE
    fill_queue(script, case, fifo, records)
    for index, offset in ((size, 0), (size + 1, 1)):
        script.add("meet_rd", spec.REG_FAULT_COUNT, fifo.count(), FAULT_COUNT_BITS)
        timed(script, fifo, records[(0, index)], index + 1, offset)
    pop_reads(script, fifo, len(fifo.records))
    finish_popped(script, case, out, fifo)


def full_pop_program(script, case, out):
    """The queue is filled with 32 records in ring order. The 33rd record is
    dropped beside a FAULT_POP in its cycle, and the 34th takes the place
    that the pop freed, each read from the setup phase after the push. Then
    every record is popped in order. The timing of the count of drops is
    left to fault_full_drop, so the first read after the drop compares the
    record count alone and FAULT_COUNT is read whole at the end of the
    reads."""
    records = pushed_records(out)
    fifo = RecordQueue()
    size = spec.FAULT_QUEUE_SIZE
    fill_queue(script, case, fifo, records)

    # dropped beside the pop that frees a place
    fifo.cycle(records[(0, size)], pop=True)
    script.add("meet_rd", spec.REG_FAULT_COUNT, fifo.count() & FAULT_HELD_BITS, FAULT_HELD_BITS)
    words, mask = fifo.head()
    for word in REC_ORDER:
        script.add("meet_rd", FAULT_RECS[word], words[word] & mask[word], mask[word])
    script.add("meet_rd", spec.REG_FAULT_COUNT, fifo.count(), FAULT_COUNT_BITS)
    timed_bell(script, 0, size + 1)
    fault_meet(script, 0, (spec.REG_FAULT_POP, 0))
    clear_fault(script)

    # the next record enters
    timed(script, fifo, records[(0, size + 1)], size + 2, 2)

    pop_reads(script, fifo, len(fifo.records))
    finish_popped(script, case, out, fifo)


def two_queue_program(script, case, out):
    """Queues 0 and 1 each ring a faulting job, queue 1 four cycles after
    queue 0, so that the jobs run side by side and both records enter the
    queue in consecutive cycles. The first two pairs measure the cycles from
    the doorbells to the first push, which can change from pair to pair, so
    each kind of timed trial is given several pairs and must meet its push in
    one of them. In the first kind, a W1C clear of FAULT whose access phase
    is the cycle after the first push leaves FAULT set and irq_o high, which
    places the second push in that cycle. The other two kinds read
    FAULT_COUNT back to back from the setup phases one and zero cycles after
    the first push. The datasheet leaves the order of the two records open,
    so each pair is popped and compared in either order."""
    records = pushed_records(out)
    emit.setup(script, case)
    script.wr(spec.REG_IRQ_ENABLE, spec.IRQ_FAULT)
    kinds = [0, 0] + [kind for _ in range(PAIR_TRIALS) for kind in (1, 2, 3)]
    for pair, kind in enumerate(kinds):
        timed_bell(script, 0, pair + 1)
        timed_bell(script, 1, pair + 1, PAIR_DELAY)
        fifo = RecordQueue()
        fifo.cycle(records[(0, pair)])
        first = fifo.count()
        fifo.cycle(records[(1, pair)])
        both = fifo.count()
        if kind == 0:
            fault_meet(script)
        elif kind == 1:
            for value in (both, both):
                script.add("meet_rd", spec.REG_FAULT_COUNT, value, FAULT_COUNT_BITS)
            fault_meet(script, 1, (spec.REG_IRQ_STATUS, spec.IRQ_FAULT), kind)
        else:
            for value in ((first, both, both) if kind == 2 else (0, both, both)):
                script.add("meet_rd", spec.REG_FAULT_COUNT, value, FAULT_COUNT_BITS)
            fault_meet(script, 2 if kind == 2 else 1, kind=kind)
        clear_fault(script)

        for qid in (0, 1):
            words, mask = records[(qid, pair)]
            script.add("faultexp", emit.beat_hex(words), emit.beat_hex(mask))
        script.add("faults")
        script.rd(spec.REG_FAULT_COUNT, 0, FAULT_COUNT_BITS)
    for kind in (1, 2, 3):
        script.add("meet_need", kind)
    script.add("faults_done")
    finish_popped(script, case, out, RecordQueue())


PAIR_TRIALS = 6
PAIRS = 2 + 3 * PAIR_TRIALS
PAIR_DELAY = 4


# records without a job beside a job record -----------------------------------

# queues of the faulting job, the failing completion write and the failing
# descriptor fetch
COLLIDE_JOB, COLLIDE_CPL, COLLIDE_DESC = 0, 3, 4
# sweep points: first R beat of the job's SLVERR burst and B of the failing
# completion record, in cycles from the last R beat of the failing
# descriptor fetch
COLLIDE_POINTS = [(job_gap, cpl_gap) for cpl_gap in range(0, 6) for job_gap in range(-16, -7)]
# a trial whose descriptor and SLVERR burst return on one port cannot place
# its point and spares it for the next trial, so every point has a spare
COLLIDE_TRIALS = 2 * len(COLLIDE_POINTS) + 4
# cycles for the last read data to land once every read is held
COLLIDE_SETTLE = 32
SIGNED_64 = (1 << 64) - 1


def collide_program(script, case, out):
    """Every trial rings one descriptor in each of the three queues and holds
    three responses at their gates: the fetch of queue 4's descriptor, whose
    data has one bit flipped, the SLVERR burst of queue 0's job, and the B
    of queue 3's completion record, answered with SLVERR. Once every other
    read has returned, the gates open so that the burst and the B fall at
    the next sweep point. Every trial must keep all three records and drop
    none. The stops are then cleared, so that the descriptor is fetched
    again without the flip and the completion record is written again.
    Whether the records of a trial enter in one cycle or in several depends
    on its timing, so they are popped and compared in either order."""
    records = pushed_records(out)
    queues = [case.queues[qid] for qid in (COLLIDE_JOB, COLLIDE_CPL, COLLIDE_DESC)]
    job_queue, cpl_queue, desc_queue = queues
    burst = case.collide_burst
    emit.setup(script, case)
    script.wr(spec.REG_IRQ_ENABLE, spec.IRQ_FAULT)
    for job_gap, cpl_gap in COLLIDE_POINTS:
        script.add("sweep_point", job_gap & SIGNED_64, cpl_gap & SIGNED_64)
    for trial in range(COLLIDE_TRIALS):
        desc = desc_queue.dr_base + trial * spec.BURST_BYTES
        cpl = cpl_queue.cr_base + trial * spec.BEAT_BYTES
        for queue in queues:
            script.wr(spec.queue_reg(queue.qid, spec.Q_DR_TAIL), trial + 1)
        for addr in (desc, burst, cpl):
            script.add("gate_wait", addr)
        script.add("gate_quiet")
        script.add("idle", COLLIDE_SETTLE)
        script.add("sweep_open", desc, burst, cpl)

        # both stops and the job's retirement
        for queue, cause in ((desc_queue, spec.CAUSE_DESC_CHECKSUM),
                             (cpl_queue, spec.CAUSE_CPL_WRITE)):
            status = spec.queue_reg(queue.qid, spec.Q_STATUS)
            script.poll(status, 1, 1)
            script.rd(status, 1 | cause << 8, 0xFF01)
        script.poll(spec.queue_reg(job_queue.qid, spec.Q_CR_TAIL), trial + 1, 0xFFFF)
        script.add("sweep_check")

        # every record of the trial kept, none dropped
        fifo = RecordQueue()
        for queue in queues:
            fifo.cycle(records[(queue.qid, trial)])
        script.rd(spec.REG_FAULT_COUNT, fifo.count(), FAULT_COUNT_BITS)
        script.rd(spec.REG_IRQ_STATUS, spec.IRQ_FAULT, spec.IRQ_FAULT)
        for queue in queues:
            words, mask = records[(queue.qid, trial)]
            script.add("faultexp", emit.beat_hex(words), emit.beat_hex(mask))
        script.add("faults")
        script.rd(spec.REG_FAULT_COUNT, 0, FAULT_COUNT_BITS)
        clear_fault(script)

        # the descriptor fetched again and the completion record written again
        for queue in (desc_queue, cpl_queue):
            script.wr(spec.queue_reg(queue.qid, spec.Q_CTRL),
                      spec.Q_CTRL_ENABLE | spec.Q_CTRL_CLEAR_STOP)
            script.poll(spec.queue_reg(queue.qid, spec.Q_CR_TAIL), trial + 1, 0xFFFF)
    script.add("sweep_done")
    script.add("faults_done")
    finish_popped(script, case, out, RecordQueue())


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

MEET_QUEUE = 6
# cycles from the B handshake of a completion record to the cycle in which
# its OKAY is taken, with no other queue's response waiting
MEET_OKAY = 3
MEET_MOD = 2
MEET_SEED_WORD = 19
SEED_TWO_BITS = (1 << 9) | (1 << 22)
MEET_TRIALS = 5
# cycles from the doorbell within which the record of a faulting job must arrive
EDGE_LIMIT = 20000


def ntt_job(queue, src, dst):
    job = queue.job(log_n=12, region_slots=2, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    forward = job.ntt(1, src.mods[0], 0, 0, 1, producer=load)
    job.store(dst, slot=0, producer=forward)
    return job


def fault_job(case, queue, src=None):
    """A LOAD of one limb and a STORE chained on it. Every read of the sixth
    data burst of the limb is answered with SLVERR. A job given the limb of
    an earlier job reads the same addresses."""
    if not src:
        src = case.limbs(12, [0])
        burst = src.limb_addr(0) + 5 * spec.BURST_BYTES
        case.read_error_range(burst, burst + spec.BURST_BYTES, spec.RESP_SLVERR, 0)
    return copy_job(case, queue, src)


def fixed_timing(case):
    """No retry, records read in order, fixed latencies and no backpressure,
    so that the cycles from a doorbell or a gate to a record repeat."""
    case.retry_limit = 0
    case.write_retry_limit = True
    case.check_detail = True
    case.faults_unread = True
    case.faults_in_order = True
    case.read_latency = (40, 40)
    case.write_latency = (20, 20)
    case.backpressure = (0, 0, 0, 0, 0)


def copy_job(case, queue, src):
    """A LOAD of one limb and a STORE chained on it, into a window of its own."""
    dst = case.out_limbs(12, [0])
    job = queue.job(log_n=12, region_slots=1, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load)
    job.check_detail = True
    job.src = src
    return job


def build(variant, seed):
    case = Case("regs:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(12, 3)):
        case.modulus(index, q)

    if variant in ("reset_values", "access", "reserved_bits"):
        queue = case.queue(7, dr_size_log=1, cr_size_log=1)
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))
        case.program = {"reset_values": reset_program, "access": access_program,
                        "reserved_bits": reserved_program}[variant]

    elif variant == "clear_bits":
        # a job retried once, a rejected job and a job that faults, each in its
        # own queue, so every clearing register holds more than one bit
        retried = case.queue(0, dr_size_log=1, cr_size_log=1)
        src = case.limbs(12, [0])
        ntt_job(retried, src, case.out_limbs(12, [0]))
        case.read_error(src.limb_addr(0) + 3 * spec.BURST_BYTES, spec.RESP_SLVERR, 1)

        rejected = case.queue(3, dr_size_log=1, cr_size_log=1)
        ntt_job(rejected, case.limbs(12, [1]), case.out_limbs(12, [1])).log_n = 11

        faulted = case.queue(5, dr_size_log=1, cr_size_log=1)
        src = case.limbs(12, [2])
        ntt_job(faulted, src, case.out_limbs(12, [2]))
        case.read_error(src.limb_addr(0) + 5 * spec.BURST_BYTES, spec.RESP_SLVERR, 0)
        case.program = clear_program

    elif variant == "wdog_default":
        # WDOG_DEFAULT of one cycle times out the job whose budget is zero; the
        # next job names its own budget and runs
        case.registers = [(spec.REG_WDOG_DEFAULT, 1)]
        queue = case.queue(1, dr_size_log=1, cr_size_log=1)
        timed_out = ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        timed_out.forced_abort = Abort(spec.CAUSE_WATCHDOG, unit=None)
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1])).wdog_budget = 0x0004_0000

    elif variant == "irq_fault":
        # a job that faults on its first attempt, then a clean job
        case.irq = True
        case.retry_limit = 0
        case.write_retry_limit = True
        queue = case.queue(3, dr_size_log=1, cr_size_log=1)
        src = case.limbs(12, [0])
        ntt_job(queue, src, case.out_limbs(12, [0]))
        case.read_error(src.limb_addr(0) + 2 * spec.BURST_BYTES, spec.RESP_SLVERR, 1)
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))
        case.program = irq_program(spec.IRQ_FAULT, spec.IRQ_QSTOP)

    elif variant == "irq_qstop":
        # queue 0 stops on a bad descriptor checksum while queue 5 runs a job
        case.irq = True
        stopped = case.queue(0, dr_size_log=1, cr_size_log=1)
        ntt_job(stopped, case.limbs(12, [0]), case.out_limbs(12, [0])).bad_checksum = True
        queue = case.queue(5, dr_size_log=1, cr_size_log=1)
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))
        case.program = irq_program(spec.IRQ_QSTOP, 0)

    elif variant in ("fault_overflow", "fault_overflow_irq"):
        # 34 jobs that fault on their first LOAD burst, RETRY_LIMIT 0
        case.retry_limit = 0
        case.write_retry_limit = True
        case.faults_unread = True
        queue = case.queue(2, dr_size_log=6, cr_size_log=6)
        src = case.limbs(12, [0])
        for _ in range(spec.FAULT_QUEUE_SIZE + 2):
            job = queue.job(log_n=12, region_slots=1, window=(0, 0))
            job.load(src, slot=0, extent=(src.addr + spec.BURST_BYTES, src.kib - 1))
        case.program = overflow_program if variant == "fault_overflow" else overflow_irq_program

    elif variant == "seed_addr_wrap":
        # the tables of moduli 58 and 59 in one run of SEED_DATA writes, both
        # used by a forward NTT
        case = Case("regs:%s" % variant, seed)
        first = spec.NUM_MODULI - 2
        for index, q in enumerate(ntt_primes(12, 3)):
            case.modulus((0, first, first + 1)[index], q)
        queue = case.queue(4, dr_size_log=1, cr_size_log=1)
        src = case.limbs(12, [first, first + 1])
        dst = case.out_limbs(12, [first, first + 1])
        job = queue.job(log_n=12, region_slots=6, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        forward = job.ntt(2, first, 0, 2, 4, producer=load)
        job.store(dst, slot=2, producer=forward)
        ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        case.program = seed_run_program(first)

    elif variant == "wdog_default_expire":
        # WDOG_DEFAULT of 64 cycles is shorter than any LOAD limb, so every
        # attempt of the job with budget zero expires in its LOAD; the next job
        # names its own budget
        case.registers = [(spec.REG_WDOG_DEFAULT, 64)]
        queue = case.queue(1, dr_size_log=1, cr_size_log=1)
        timed_out = ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        timed_out.forced_abort = Abort(spec.CAUSE_WATCHDOG)
        timed_out.check_detail = True
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1])).wdog_budget = 0x0004_0000

    elif variant == "wdog_default_ok":
        # WDOG_DEFAULT of 4,096 cycles covers every limb of jobs with budget zero
        case.registers = [(spec.REG_WDOG_DEFAULT, 4096)]
        queue = case.queue(1, dr_size_log=1, cr_size_log=1)
        ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))

    elif variant == "fault_overflow_pop":
        # 34 jobs that fault on their first LOAD burst, one after another
        case.retry_limit = 0
        case.write_retry_limit = True
        case.faults_unread = True
        case.faults_in_order = True
        queue = case.queue(2, dr_size_log=6, cr_size_log=6)
        src = case.limbs(12, [0])
        for _ in range(spec.FAULT_QUEUE_SIZE + 2):
            job = queue.job(log_n=12, region_slots=1, window=(0, 0))
            job.load(src, slot=0, extent=(src.addr + spec.BURST_BYTES, src.kib - 1))
        case.program = overflow_pop_program

    elif variant == "meet_irq_clear":
        # the B of record 1 is not due before the host holds it
        case.write_latency = (100, 100)
        queue = case.queue(MEET_QUEUE, dr_size_log=1, cr_size_log=1)
        ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))
        case.program = meet_irq_program

    elif variant == "meet_tail_edge":
        case.write_latency = (100, 100)
        queue = case.queue(MEET_QUEUE, dr_size_log=3, cr_size_log=2)
        for index in range(4):
            ntt_job(queue, case.limbs(12, [index % 3]), case.out_limbs(12, [index % 3]))
        case.program = meet_edge_program

    elif variant == "meet_cr_head":
        queue = case.queue(MEET_QUEUE, dr_size_log=1, cr_size_log=0)
        ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]))
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]))
        case.program = meet_head_program

    elif variant == "meet_seed_valid":
        # transforms of untouched region words, which fail on the seed word
        # before any result is formed, with fixed read latency and no
        # backpressure so that every job takes the same time to the error
        case.retry_limit = 0
        case.write_retry_limit = True
        case.read_latency = (40, 40)
        case.write_latency = (20, 20)
        case.backpressure = (0, 0, 0, 0, 0)
        case.seed_faults = {MEET_MOD}
        case.seed_words = {MEET_MOD: MEET_SEED_WORD}
        queue = case.queue(0, dr_size_log=3, cr_size_log=3)
        for index in range(MEET_TRIALS):
            job = queue.job(log_n=12, region_slots=2)
            job.fresh_region = True
            job.ntt(1, MEET_MOD, 0, 0, 1)
            if index:
                job.moduli_rewritten = {MEET_MOD}
        case.program = meet_seed_program

    elif variant in ("fault_count_push", "fault_count_push_gap"):
        # fixed latencies and no backpressure, so that both variants reach the
        # record in the same cycle after the doorbell
        case.retry_limit = 0
        case.write_retry_limit = True
        case.check_detail = True
        case.read_latency = (40, 40)
        case.write_latency = (20, 20)
        case.backpressure = (0, 0, 0, 0, 0)
        fault_job(case, case.queue(0, dr_size_log=1, cr_size_log=1))
        case.program = fault_push_program(0 if variant == "fault_count_push" else 1)

    elif variant == "fault_pop_next":
        case.retry_limit = 0
        case.write_retry_limit = True
        case.check_detail = True
        case.faults_unread = True
        case.faults_in_order = True
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        for _ in range(3):
            fault_job(case, queue)
        case.program = fault_pop_program

    elif variant in ("fault_push_pop", "fault_pop_empty", "fault_full_drop", "fault_full_pop",
                     "fault_two_queues"):
        # fixed latencies and no backpressure, so that the cycles from a
        # doorbell to its record repeat from job to job
        fixed_timing(case)
        jobs = {"fault_push_pop": 7, "fault_pop_empty": 7,
                "fault_full_drop": spec.FAULT_QUEUE_SIZE + 2,
                "fault_full_pop": spec.FAULT_QUEUE_SIZE + 2, "fault_two_queues": PAIRS}[variant]
        # every job of a queue reads the same limb for the same reason
        for qid in range(2 if variant == "fault_two_queues" else 1):
            queue = case.queue(qid, dr_size_log=6, cr_size_log=6)
            first = fault_job(case, queue)
            for _ in range(jobs - 1):
                fault_job(case, queue, first.src)
        case.program = {"fault_push_pop": push_pop_program, "fault_pop_empty": pop_empty_program,
                        "fault_full_drop": full_drop_program, "fault_full_pop": full_pop_program,
                        "fault_two_queues": two_queue_program}[variant]

    elif variant == "fault_no_job_collide":
        # fixed latencies and no backpressure, so that every response held at
        # a gate is taken a fixed number of cycles after its gate opens
        fixed_timing(case)
        case.timeout = 2000 * COLLIDE_TRIALS
        size_log = (COLLIDE_TRIALS - 1).bit_length()
        job_queue, cpl_queue, desc_queue = (case.queue(qid, dr_size_log=size_log,
                                                       cr_size_log=size_log)
                                            for qid in (COLLIDE_JOB, COLLIDE_CPL, COLLIDE_DESC))
        cpl_queue.clear_stops = desc_queue.clear_stops = COLLIDE_TRIALS

        # the first beat of the sixth data burst fails in every job of queue 0
        src = case.limbs(12, [0])
        case.collide_burst = src.limb_addr(0) + 5 * spec.BURST_BYTES
        case.read_error(case.collide_burst, spec.RESP_SLVERR, 0)
        case.gate_r(case.collide_burst, 0)
        for trial in range(COLLIDE_TRIALS):
            copy_job(case, job_queue, src)

            # queues 3 and 4 hold descriptors that validation refuses for their
            # log N, so they retire at once and move no data
            for queue in (cpl_queue, desc_queue):
                queue.job(log_n=11, region_slots=1).raw([0] * 16)
            cpl = cpl_queue.cr_base + trial * spec.BEAT_BYTES
            case.write_error(cpl, spec.RESP_SLVERR, 1)
            case.gate_b(cpl)
            desc = desc_queue.dr_base + trial * spec.BURST_BYTES
            case.flip(desc + 2 * spec.BEAT_BYTES, 3, 17, 1)
            case.gate_r(desc)
        case.program = collide_program

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
