# =============================================================================
# emit.py : memory images and testbench script of one case
# =============================================================================

import os

import numpy as np

from . import spec
from .engine import Model


def beat_hex(words):
    return "".join("%08x" % (int(word) & spec.WORD_MASK) for word in reversed(list(words)))


def _readmem(path, beats):
    with open(path, "w") as handle:
        last = None
        for addr, words in beats:
            key = addr // spec.BEAT_BYTES
            if last is None or key != last + 1:
                handle.write("@%x\n" % key)
            handle.write(beat_hex(words) + "\n")
            last = key


# -----------------------------------------------------------------------------
# Host program pieces
# -----------------------------------------------------------------------------

class Script:
    def __init__(self):
        self.lines = []

    def add(self, *items):
        self.lines.append(" ".join(item if isinstance(item, str) else "%x" % item for item in items))

    def comment(self, text):
        self.lines.append("# " + text)

    def wr(self, addr, data):
        self.add("wr", addr, data & spec.WORD_MASK)

    def rd(self, addr, value, mask=spec.WORD_MASK):
        self.add("rd", addr, value & mask, mask)

    def poll(self, addr, value, mask=spec.WORD_MASK):
        self.add("poll", addr, value & mask, mask)


def program_moduli(script, case):
    for mod in sorted(case.moduli.values(), key=lambda item: item.index):
        if not mod.program:
            continue
        script.comment("modulus %d q=%d" % (mod.index, mod.q))
        script.wr(spec.mod_reg(mod.index, spec.MOD_Q), mod.q)
        script.wr(spec.mod_reg(mod.index, spec.MOD_MU_LO), mod.mu & spec.WORD_MASK)
        script.wr(spec.mod_reg(mod.index, spec.MOD_MU_HI), mod.mu >> 32)
        cfg = (mod.k & 0x3F) | ((mod.max_log_n & 0x1F) << 8)
        cfg |= spec.MOD_CFG_VALID if mod.valid else 0
        script.wr(spec.mod_reg(mod.index, spec.MOD_CFG), cfg)
        script.rd(spec.mod_reg(mod.index, spec.MOD_CFG), cfg, 0x11F3F)
        if mod.valid:
            script.wr(spec.REG_SEED_ADDR, spec.SEED_WORDS * mod.index)
            for word in mod.seeds():
                script.wr(spec.REG_SEED_DATA, word)


def program_queues(script, case):
    for queue in case.queues.values():
        qid = queue.qid
        script.comment("queue %d" % qid)
        script.wr(spec.queue_reg(qid, spec.Q_DR_BASE_LO), queue.dr_base & 0xFFFF_FC00)
        script.wr(spec.queue_reg(qid, spec.Q_DR_BASE_HI), queue.dr_base >> 32)
        script.wr(spec.queue_reg(qid, spec.Q_DR_SIZE_LOG), queue.dr_size_log)
        script.wr(spec.queue_reg(qid, spec.Q_CR_BASE_LO), queue.cr_base & 0xFFFF_FFC0)
        script.wr(spec.queue_reg(qid, spec.Q_CR_BASE_HI), queue.cr_base >> 32)
        script.wr(spec.queue_reg(qid, spec.Q_CR_SIZE_LOG), queue.cr_size_log)
        script.rd(spec.queue_reg(qid, spec.Q_DR_BASE_LO), queue.dr_base & 0xFFFF_FC00)
        script.rd(spec.queue_reg(qid, spec.Q_CR_BASE_LO), queue.cr_base & 0xFFFF_FFC0)
        script.wr(spec.queue_reg(qid, spec.Q_CTRL), spec.Q_CTRL_ENABLE)


def setup(script, case):
    script.poll(spec.REG_STATUS, spec.STATUS_CLEAR_DONE, spec.STATUS_CLEAR_DONE)
    if case.write_retry_limit:
        script.wr(spec.REG_RETRY_LIMIT, case.retry_limit)
    for addr, value in case.registers:
        script.wr(addr, value)
    program_moduli(script, case)
    program_queues(script, case)
    if case.irq:
        script.wr(spec.REG_IRQ_ENABLE, 0xFFFF)


def doorbells(script, case):
    for queue in case.queues.values():
        for tail, idle in (queue.doorbells or [(queue.tail, 0)]):
            if idle:
                script.add("idle", idle)
            script.wr(spec.queue_reg(queue.qid, spec.Q_DR_TAIL), tail)


def after_reset(script, case, status_mask):
    """First access inside the internal reset, then the reset values of the
    queue registers, the modulus VALID bits and STATUS under status_mask."""
    script.add("wr_first", spec.REG_RETRY_LIMIT, 3)
    script.rd(spec.REG_RETRY_LIMIT, 3, 0xF)
    script.rd(spec.REG_ID, spec.ID_VALUE)
    for queue in case.queues.values():
        script.rd(spec.queue_reg(queue.qid, spec.Q_CTRL), 0, 0x3)
        script.rd(spec.queue_reg(queue.qid, spec.Q_DR_TAIL), 0, 0xFFFF)
        script.rd(spec.queue_reg(queue.qid, spec.Q_DR_HEAD), 0, 0xFFFF)
        script.rd(spec.queue_reg(queue.qid, spec.Q_CR_TAIL), 0, 0xFFFF)
    for mod in case.moduli.values():
        script.rd(spec.mod_reg(mod.index, spec.MOD_CFG), 0, spec.MOD_CFG_VALID)
    script.rd(spec.REG_STATUS, 0, status_mask)
    script.wr(spec.REG_RETRY_LIMIT, case.retry_limit)


def finish(script, case, out):
    script.add("cpl")
    script.add("idle", 200)
    script.add("faults")
    script.add("faults_done")
    any_stopped = False
    for queue in case.queues.values():
        qid = queue.qid
        retired = out.retired.get(qid, 0)
        stopped = out.stopped.get(qid)
        script.rd(spec.queue_reg(qid, spec.Q_DR_HEAD), retired, 0xFFFF)
        script.rd(spec.queue_reg(qid, spec.Q_CR_TAIL), retired, 0xFFFF)
        script.rd(spec.queue_reg(qid, spec.Q_DR_TAIL), queue.tail, 0xFFFF)
        if stopped:
            any_stopped = True
            script.rd(spec.queue_reg(qid, spec.Q_STATUS), 1 | (stopped << 8), 0xFF01)
        else:
            script.add("pollt", spec.queue_reg(qid, spec.Q_STATUS), 0, 0x1F0001, case.idle_wait)
    script.rd(spec.REG_QUEUE_FAILED, out.queue_failed, 0xFFFF)
    script.rd(spec.REG_RETRIES, out.retries)
    script.rd(spec.REG_JOB_ERR, out.job_err)
    script.rd(spec.REG_ECC_CORR, out.ecc_corr)
    if out.ecc_uncorr_exact:
        script.rd(spec.REG_ECC_UNCORR, out.ecc_uncorr)
    else:
        script.add("rdge", spec.REG_ECC_UNCORR, out.ecc_uncorr, spec.WORD_MASK)
    script.rd(spec.REG_FAULT_COUNT, out.faults_dropped << 16, 0xFFFF003F)
    if any_stopped:
        script.rd(spec.REG_STATUS, spec.STATUS_CLEAR_DONE, spec.STATUS_CLEAR_DONE)
    else:
        script.add("pollt", spec.REG_STATUS, spec.STATUS_CLEAR_DONE | spec.STATUS_IDLE, 0x1F3F03,
                   case.idle_wait)
    if case.irq:
        script.rd(spec.REG_IRQ_STATUS, out.irq_status & 0x30000, 0x3FFFF & ~0xFFFF)
        script.add("irq_low")
    else:
        script.rd(spec.REG_IRQ_STATUS, out.irq_status, 0x3FFFF)


def standard_program(script, case, out):
    setup(script, case)
    doorbells(script, case)
    finish(script, case, out)


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------

def declarations(script, case, out):
    script.add("timeout", case.timeout)
    script.add("spad_rows", case.spad_rows)
    script.add("rlat", *case.read_latency)
    script.add("blat", *case.write_latency)
    script.add("bp", *case.backpressure)
    script.add("irq", 1 if case.irq else 0)
    for low, high in out.write_ranges:
        script.add("wrange", low, high)
    for queue in case.queues.values():
        script.add("wrange", queue.cr_base, queue.cr_base + (1 << queue.cr_size_log) * spec.BEAT_BYTES)
        script.add("crring", queue.qid, queue.cr_base, queue.cr_size_log)
    for addr, q in out.store_bursts:
        script.add("store", addr, q)
    for qid, records in sorted(out.completions.items()):
        for words, mask in records:
            script.add("cplexp", qid, beat_hex(words), beat_hex(mask))
    for words, mask in out.faults:
        script.add("faultexp", beat_hex(words), beat_hex(mask))
    for item in case.injections:
        if item.kind == "flip":
            script.add("flip", item.addr, item.word, item.bit, item.count)
        elif item.kind in ("bhold", "awhold", "rhold", "bdefer", "rgate", "bgate"):
            script.add(item.kind, item.addr, item.cycles, item.count)
        elif item.kind == "readyhold":
            script.add(item.kind, item.addr, item.cycles, item.count)
        elif item.kind == "bhold_cpl":
            script.add(item.kind, item.addr, item.queue, item.ring, item.cycles)
        elif getattr(item, "high", None) is not None:
            script.add("rerr_range", item.addr, item.high, item.resp, item.count)
        else:
            script.add(item.kind, item.addr, item.resp, item.count)


def generate(case, outdir):
    """Run the model on a case and write its files into outdir."""
    os.makedirs(outdir, exist_ok=True)
    out = Model(case).run()

    _readmem(os.path.join(outdir, "mem_init.hex"), case.mem.beats())

    expect = []
    masks = []
    full = np.full(spec.BEAT_WORDS, spec.WORD_MASK, dtype=np.uint64)
    seen = set()
    for low, high in out.compare:
        for addr in range(low & ~63, high, spec.BEAT_BYTES):
            if addr in seen:
                continue
            seen.add(addr)
            words = out.final.read(addr, spec.BEAT_WORDS)
            if addr in out.unknown_beats:
                mask = np.zeros(spec.BEAT_WORDS, dtype=np.uint64)
            elif addr in out.record_masks:
                mask = np.asarray(out.record_masks[addr], dtype=np.uint64)
            else:
                mask = full
            expect.append((addr, words))
            masks.append((addr, mask))
    order = sorted(range(len(expect)), key=lambda position: expect[position][0])
    _readmem(os.path.join(outdir, "mem_expect.hex"), [expect[position] for position in order])
    _readmem(os.path.join(outdir, "mem_mask.hex"), [masks[position] for position in order])

    script = Script()
    script.comment("case %s seed %d" % (case.name, case.seed))
    declarations(script, case, out)
    if case.program is None:
        standard_program(script, case, out)
    else:
        case.program(script, case, out)
    script.add("end")
    with open(os.path.join(outdir, "script.txt"), "w") as handle:
        handle.write("\n".join(script.lines) + "\n")

    summary = []
    for qid, records in sorted(out.completions.items()):
        for words, _ in records:
            summary.append("q%d ring %d tag %08x status %d attempts %d cause %d rule %d" % (
                qid, words[1] & 0xFFFF, words[0], words[2] & 0xF, (words[2] >> 4) & 0xF,
                (words[2] >> 8) & 0xFF, (words[2] >> 16) & 0xFF))
    summary.append("faults %d retries %d job_err %d queue_failed %04x" % (
        len(out.faults), out.retries, out.job_err, out.queue_failed))
    summary.extend(case.notes)
    with open(os.path.join(outdir, "expected.txt"), "w") as handle:
        handle.write("\n".join(summary) + "\n")
    return out
