# =============================================================================
# apb.py : register access types, reset values and refused writes
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes

QUEUE = 4


def register_program(script, case, out):
    script.poll(spec.REG_STATUS, spec.STATUS_CLEAR_DONE, spec.STATUS_CLEAR_DONE)

    # reset values
    for addr, value in sorted(spec.RESET_VALUES.items()):
        script.rd(addr, value)
    script.rd(spec.REG_STATUS, spec.STATUS_CLEAR_DONE | spec.STATUS_IDLE, 0x3F03)
    for addr in (spec.REG_ECC_CORR, spec.REG_ECC_UNCORR, spec.REG_JOB_ERR, spec.REG_RETRIES,
                 spec.REG_FAULT_COUNT, spec.REG_FAULT_REC0, spec.REG_FAULT_REC0 + 16):
        script.rd(addr, 0)
    for offset in (spec.Q_DR_BASE_LO, spec.Q_DR_SIZE_LOG, spec.Q_DR_HEAD, spec.Q_DR_TAIL,
                   spec.Q_CR_HEAD, spec.Q_CR_TAIL, spec.Q_CTRL, spec.Q_STATUS):
        script.rd(spec.queue_reg(QUEUE, offset), 0)
    script.rd(spec.mod_reg(17, spec.MOD_CFG), 0, spec.MOD_CFG_VALID)

    # unmapped addresses, read-only and write-only registers
    for addr in (0x02C, 0x05C, 0x068, 0x0FC, 0x0800, 0x1400, 0xFFFC):
        script.add("rde", addr)
        script.add("wre", addr, 0x5A5A5A5A)
    for addr in (spec.REG_ID, spec.REG_STATUS, spec.REG_FAULT_COUNT, spec.REG_FAULT_REC0,
                 spec.queue_reg(QUEUE, spec.Q_DR_HEAD), spec.queue_reg(QUEUE, spec.Q_CR_TAIL),
                 spec.queue_reg(QUEUE, spec.Q_STATUS)):
        script.add("wre", addr, 0xFFFFFFFF)
    script.rd(spec.REG_ID, spec.ID_VALUE)
    script.rd(spec.REG_SEED_DATA, 0)
    script.rd(spec.REG_FAULT_POP, 0)

    # read-write registers
    script.wr(spec.REG_WDOG_DEFAULT, 0x00ABCDEF)
    script.rd(spec.REG_WDOG_DEFAULT, 0x00ABCDEF)
    script.wr(spec.REG_WDOG_DEFAULT, spec.RESET_VALUES[spec.REG_WDOG_DEFAULT])
    script.wr(spec.REG_IRQ_ENABLE, 0x3FFFF)
    script.rd(spec.REG_IRQ_ENABLE, 0x3FFFF, 0x3FFFF)
    script.wr(spec.REG_IRQ_ENABLE, 0)
    script.wr(spec.REG_SEED_ADDR, 0x0123)
    script.wr(spec.REG_SEED_DATA, 0x11111111)
    script.wr(spec.REG_SEED_DATA, 0x22222222)
    script.rd(spec.REG_SEED_ADDR, 0x0125, 0x3FFF)
    script.wr(spec.mod_reg(17, spec.MOD_Q), 0x8765_4321)
    script.wr(spec.mod_reg(17, spec.MOD_MU_LO), 0x1357_9BDF)
    script.wr(spec.mod_reg(17, spec.MOD_MU_HI), 1)
    script.rd(spec.mod_reg(17, spec.MOD_Q), 0x8765_4321)
    script.rd(spec.mod_reg(17, spec.MOD_MU_LO), 0x1357_9BDF)
    script.rd(spec.mod_reg(17, spec.MOD_MU_HI), 1, 1)

    # ring registers: low bits read zero, size writes clear the pointers
    reg = lambda offset: spec.queue_reg(QUEUE, offset)
    script.wr(reg(spec.Q_DR_BASE_LO), 0x1234_57FF)
    script.rd(reg(spec.Q_DR_BASE_LO), 0x1234_5400)
    script.wr(reg(spec.Q_CR_BASE_LO), 0x1234_567F)
    script.rd(reg(spec.Q_CR_BASE_LO), 0x1234_5640)
    script.wr(reg(spec.Q_DR_BASE_HI), 0xFFFF_ABCD)
    script.rd(reg(spec.Q_DR_BASE_HI), 0xABCD, 0xFFFF)
    script.wr(reg(spec.Q_DR_SIZE_LOG), 3)
    script.wr(reg(spec.Q_DR_TAIL), 5)
    script.rd(reg(spec.Q_DR_TAIL), 5, 0xFFFF)
    script.wr(reg(spec.Q_DR_SIZE_LOG), 3)
    script.rd(reg(spec.Q_DR_TAIL), 0, 0xFFFF)
    script.wr(reg(spec.Q_CR_SIZE_LOG), 2)
    script.wr(reg(spec.Q_CR_HEAD), 3)
    script.rd(reg(spec.Q_CR_HEAD), 3, 0xFFFF)
    script.wr(reg(spec.Q_CR_SIZE_LOG), 2)
    script.rd(reg(spec.Q_CR_HEAD), 0, 0xFFFF)

    # ring writes refused while the queue is enabled
    script.wr(reg(spec.Q_CTRL), spec.Q_CTRL_ENABLE | spec.Q_CTRL_CLEAR_STOP)
    script.rd(reg(spec.Q_CTRL), spec.Q_CTRL_ENABLE, 0x3)
    for offset in (spec.Q_DR_BASE_LO, spec.Q_DR_BASE_HI, spec.Q_DR_SIZE_LOG, spec.Q_CR_BASE_LO,
                   spec.Q_CR_BASE_HI, spec.Q_CR_SIZE_LOG):
        script.add("wre", reg(offset), 0)
    script.rd(reg(spec.Q_DR_BASE_LO), 0x1234_5400)
    script.rd(reg(spec.Q_CR_BASE_LO), 0x1234_5640)
    script.wr(reg(spec.Q_CTRL), 0)
    script.rd(reg(spec.Q_CTRL), 0, 0x3)

    # then a job through the same queue
    emit.setup(script, case)
    emit.doorbells(script, case)
    emit.finish(script, case, out)


def build(variant, seed):
    case = Case("apb:%s" % variant, seed)
    if variant != "registers":
        raise ValueError("unknown variant %s" % variant)
    case.modulus(17, ntt_primes(12, 1)[0])
    queue = case.queue(QUEUE, dr_size_log=1, cr_size_log=1)
    src = case.limbs(12, [17])
    dst = case.out_limbs(12, [17])
    job = queue.job(log_n=12, region_slots=2, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    forward = job.ntt(1, 17, 0, 0, 1, producer=load)
    job.store(dst, slot=0, producer=forward)
    case.program = register_program
    return case
