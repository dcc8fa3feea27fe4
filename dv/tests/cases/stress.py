# =============================================================================
# stress.py : random mixed programs over several queues
# =============================================================================

import random

from vzmodel import Case
from vzmodel import aut
from vzmodel import bcu
from vzmodel import desc
from vzmodel import emit
from vzmodel import spec
from vzmodel import vmu
from vzmodel.arith import Quad
from vzmodel.arith import ntt_primes

# moduli 0 to 15, every one good up to 2^16
NUM_MODS = 16
# limbs per step and largest region by ring degree, so that four queues share
# the reduced scratchpad of 64 pages
LIMBS_BY_LOG_N = {12: 3, 13: 2, 14: 1}
LOG_N_WEIGHTS = ((12, 6), (13, 3), (14, 1))


# -----------------------------------------------------------------------------
# Moduli
# -----------------------------------------------------------------------------

def program_moduli(case, count=NUM_MODS):
    for index, q in enumerate(ntt_primes(16, count)):
        case.modulus(index, q, choice=2 * (index % 8) + 1)


# -----------------------------------------------------------------------------
# One job built stage by stage
# -----------------------------------------------------------------------------

class Data:
    """Limbs held in the region: first slot, limb count, first modulus, the
    step that wrote them and whether other steps still read the slots."""

    def __init__(self, slot, count, first_mod, step, tapped=False):
        self.slot = slot
        self.count = count
        self.first_mod = first_mod
        self.step = step
        self.tapped = tapped

    @property
    def mods(self):
        return list(range(self.first_mod, self.first_mod + self.count))


class JobPlan:
    """Steps of one job; every result goes to fresh slots unless a step works in
    place on data that nothing else reads, and the STOREs come last so that the
    output limbs sit together in memory under the write window."""

    def __init__(self, case, rnd, queue, log_n, wait_prev=False):
        self.case = case
        self.rnd = rnd
        self.queue = queue
        self.log_n = log_n
        self.n = 1 << log_n
        self.job = queue.job(log_n=log_n, region_slots=1, wait_prev=wait_prev)
        self.slots = 0
        self.stores = []
        # memory the testbench may inject an error into: (kind, address, job)
        self.targets = []
        self.dead = False
        self.units = set()

    # slots and dependencies ----------------------------------------------------

    def take(self, count):
        first = self.slots
        self.slots += count
        return first

    def sync(self, data, whole_only=False):
        """Producer fields for a step that reads `data` alone."""
        if data.step is None:
            return {}
        whole = whole_only or self.rnd.random() < 0.4
        return dict(producer=data.step, sync_whole=whole)

    def in_place(self, data):
        return not data.tapped and self.rnd.random() < 0.3

    def tap(self, data):
        """Store intermediate data as well, at the end of the job."""
        if self.rnd.random() < 0.25:
            data.tapped = True
            self.stores.append(data)

    # stages -------------------------------------------------------------------

    def load(self, count, first_mod, src=None, barrier=False):
        if src is None:
            src = self.case.limbs(self.log_n, list(range(first_mod, first_mod + count)))
            for limb in range(count):
                base = src.limb_addr(limb)
                self.targets.append(("data", base + 1024 * self.rnd.randrange(self.n // 256)
                                     + 64 * self.rnd.randrange(16)))
                self.targets.append(("trailer", base + 4 * self.n))
        slot = self.take(count)
        granule = self.rnd.randrange(2)
        step = self.job.load(src, slot=slot, granule=granule, barrier=barrier)
        self.units.add("load")
        return Data(slot, count, first_mod, step)

    def ntt(self, data, inverse):
        odd = ((self.log_n + 1) // 2) % 2 == 1
        if self.in_place(data):
            out = data.slot
            tmp = self.take(data.count)
            tmp2 = self.take(data.count) if odd else 0
        else:
            tmp = self.take(data.count)
            out = self.take(data.count)
            tmp2 = 0
        step = self.job.ntt(data.count, data.first_mod, data.slot, out, tmp, tmp2, inverse=inverse,
                            barrier=self.rnd.random() < 0.1, **self.sync(data))
        self.units.add("ntt")
        return Data(out, data.count, data.first_mod, step)

    def vector(self, data):
        choices = ["add", "sub", "mul", "mulc"]
        last = data.slot + data.count == self.slots
        if last:
            choices += ["mac", "mac_key"]
        op = self.rnd.choice(choices)
        count = data.count
        mods = data.mods
        self.units.add("vmu")
        if op in ("add", "sub", "mul"):
            other = self.load(count, data.first_mod)
            out = data.slot if self.in_place(data) else self.take(count)
            handler = getattr(vmu, op)
            step = handler(self.job, count, data.first_mod, data.slot, other.slot, out,
                           barrier=True)
            return Data(out, count, data.first_mod, step)
        if op == "mulc":
            block = vmu.const_block(self.case, mods, self.log_n)
            self.targets.append(("const", block.addr))
            out = data.slot if self.in_place(data) else self.take(count)
            step = vmu.mulc(self.job, block, data.slot, out, **self.sync(data))
            return Data(out, count, data.first_mod, step)
        if op == "mac":
            terms = self.rnd.randint(1, 2)
            for _ in range(terms - 1):
                self.load(count, data.first_mod)
            operand_b = self.take(0)
            for _ in range(terms):
                self.load(count, data.first_mod)
            out = self.take(count)
            step = vmu.mac(self.job, count, data.first_mod, terms, data.slot, operand_b, out,
                           barrier=True)
            return Data(out, count, data.first_mod, step)
        terms = self.rnd.randint(1, 3)
        for _ in range(terms - 1):
            self.load(count, data.first_mod)
        keys = vmu.key_material(self.case, self.log_n, mods, terms)
        self.targets.append(("key", keys.burst_addr(count - 1, self.rnd.randrange(self.n // 128),
                                                    terms - 1)))
        key_slots = self.rnd.randint(1, 2)
        key_slot = self.take(key_slots)
        out = self.take(count)
        out2 = self.take(count)
        step = vmu.mac_key(self.job, keys, data.slot, out, out2, key_slot, key_slots, barrier=True)
        second = Data(out2, count, data.first_mod, step, tapped=True)
        self.stores.append(second)
        return Data(out, count, data.first_mod, step)

    def automorphism(self, data):
        k = 2 * self.rnd.randrange(self.n) + 1
        out = self.take(data.count)
        step = aut.add(self.job, data.count, data.first_mod, data.slot, out, k, **self.sync(data))
        self.units.add("aut")
        return Data(out, data.count, data.first_mod, step)

    def conversion(self, data):
        choices = ["lincomb", "ext"] + (["rescale"] if data.count >= 2 else [])
        op = self.rnd.choice(choices)
        self.units.add("bcu")
        common = self.sync(data, whole_only=True)
        if op == "rescale":
            qs = [self.case.moduli[index].q for index in data.mods]
            addr = bcu.place_block(self.case, bcu.rescale_constants(qs), data.first_mod,
                                   self.log_n)
            self.targets.append(("const", addr))
            out = self.take(data.count - 1)
            step = bcu.add(self.job, spec.OP_BCU_RESCALE, data.count, data.first_mod, data.slot,
                           out, addr, **common)
            return Data(out, data.count - 1, data.first_mod, step)
        targets = self.rnd.randint(1, 3)
        first = self.rnd.randrange(NUM_MODS - targets + 1)
        dst_mods = list(range(first, first + targets))
        if op == "lincomb":
            table = [[self.rnd.getrandbits(32) for _ in range(data.count)]
                     for _ in range(targets)]
            addends = [self.rnd.getrandbits(32) for _ in range(targets)]
            words = bcu.lincomb_constants(table, addends)
            extra = {}
            opcode = spec.OP_BCU_LINCOMB
        else:
            src_qs = [self.case.moduli[index].q for index in data.mods]
            dst_ps = [self.case.moduli[index].q for index in dst_mods]
            words = bcu.ext_constants(src_qs, dst_ps)
            extra = dict(slot_tmp=self.take(data.count), src_mod=data.first_mod)
            opcode = spec.OP_BCU_EXT
        addr = bcu.place_block(self.case, words, first, self.log_n)
        self.targets.append(("const", addr))
        out = self.take(targets)
        step = bcu.add(self.job, opcode, targets, first, data.slot, out, addr,
                       src_count=data.count, **extra, **common)
        return Data(out, targets, first, step)

    # outputs --------------------------------------------------------------------

    def finish(self, final):
        """STOREs of the final data and of the tapped data, in one window."""
        outputs = [final] + [data for data in self.stores if data is not final]
        spare = spec.MAX_STEPS - len(self.job.steps)
        outputs = outputs[:max(spare, 1)]
        sets = []
        for data in outputs:
            dst = self.case.out_limbs(self.log_n, data.mods)
            sets.append(dst)
            granule = self.rnd.randrange(2)
            common = self.sync(data)
            if data.tapped and data is not final:
                common = dict(producer=data.step, sync_whole=True) if data.step is not None else {}
            self.job.store(dst, slot=data.slot, granule=granule, **common)
            for limb in range(data.count):
                self.targets.append(("store", dst.limb_addr(limb)
                                     + 1024 * self.rnd.randrange(self.n // 256)))
        self.units.add("store")
        self.job.window = Case.window_of(*sets)
        self.job.region_slots = self.slots
        return sets[0]


# -----------------------------------------------------------------------------
# Random jobs
# -----------------------------------------------------------------------------

def random_job(case, rnd, queue, previous=None, allowed=None):
    """A job of random stages; with `previous` (limbs the last job of the queue
    stored) it waits for that job and reads its output."""
    if previous is not None:
        log_n = previous.log_n
    else:
        log_n = rnd.choices([item[0] for item in LOG_N_WEIGHTS],
                            [item[1] for item in LOG_N_WEIGHTS])[0]
    plan = JobPlan(case, rnd, queue, log_n, wait_prev=previous is not None)
    if previous is not None:
        data = plan.load(previous.count, previous.mods[0], src=previous)
    else:
        count = rnd.randint(1, LIMBS_BY_LOG_N[log_n])
        first = rnd.randrange(NUM_MODS - count + 1)
        data = plan.load(count, first)
    plan.tap(data)

    stages = [stage for stage, chance in (("ntt", 0.7), ("vector", 0.6), ("aut", 0.5),
                                          ("inverse", 0.5), ("conversion", 0.45))
              if rnd.random() < chance and (allowed is None or stage in allowed)]
    for stage in stages:
        if len(plan.job.steps) > spec.MAX_STEPS - 4:
            break
        if stage == "ntt":
            data = plan.ntt(data, inverse=False)
        elif stage == "vector":
            data = plan.vector(data)
        elif stage == "aut":
            data = plan.automorphism(data)
        elif stage == "inverse":
            data = plan.ntt(data, inverse=True)
        else:
            data = plan.conversion(data)
        if stage != "conversion":
            plan.tap(data)
    result = plan.finish(data)
    return plan, result


def spoil(job, rnd):
    """Break one validation rule of a built job; the model finds the rule."""
    kind = rnd.choice(["limbs", "opcode", "slots", "window", "producer"])
    step = rnd.randrange(len(job.steps))
    if kind == "limbs":
        job.steps[step][1] &= ~0x7F
    elif kind == "opcode":
        job.steps[step][0] = (job.steps[step][0] & ~0xFF) | 0x7F
    elif kind == "slots":
        job.region_slots = max(1, job.region_slots - 1)
    elif kind == "window":
        base, length = job.window
        job.window = (base + 64, length)
    else:
        job.steps[step][0] |= (1 << 12) | (min(step + 1, 15) << 8) | (1 << 13)


# -----------------------------------------------------------------------------
# Injected errors
# -----------------------------------------------------------------------------

def inject(case, rnd, plans):
    """At most one error of a kind that the specification detects and
    recovers from, usually once, sometimes on every attempt."""
    kind = rnd.choice(["none", "flip", "rerr", "berr", "desc", "cpl", "stream"])
    persist = rnd.random() < 0.15
    count = 0 if persist else 1
    # only jobs that run read their targets, so an error placed elsewhere
    # would never fire
    targets = [(plan, item) for plan in plans if not plan.dead for item in plan.targets]
    if kind == "flip":
        choices = [(p, t) for p, t in targets if t[0] in ("data", "trailer")]
        if choices:
            _, (what, addr) = rnd.choice(choices)
            word = rnd.randrange(2) if what == "trailer" else rnd.randrange(16)
            case.flip(addr, word, rnd.randrange(32), count)
            return "flip %s %x" % (what, addr)
    elif kind == "rerr":
        choices = [(p, t) for p, t in targets if t[0] in ("data", "trailer")]
        if choices:
            _, (what, addr) = rnd.choice(choices)
            resp = rnd.choice([spec.RESP_SLVERR, spec.RESP_DECERR])
            case.read_error(addr, resp, count)
            return "read error %s %x" % (what, addr)
    elif kind == "berr":
        choices = [(p, t) for p, t in targets if t[0] == "store"]
        if choices:
            _, (_, addr) = rnd.choice(choices)
            case.write_error(addr, rnd.choice([spec.RESP_SLVERR, spec.RESP_DECERR]), count)
            return "write error %x" % addr
    elif kind == "stream":
        choices = [(p, t) for p, t in targets if t[0] in ("const", "key")]
        if choices:
            _, (what, addr) = rnd.choice(choices)
            case.read_error(addr, spec.RESP_SLVERR, 1)
            return "read error %s %x" % (what, addr)
    elif kind == "desc":
        queue = rnd.choice(list(case.queues.values()))
        index = rnd.randrange(len(queue.jobs))
        case.flip(queue.dr_base + index * spec.BURST_BYTES + 64 * rnd.randrange(16),
                  rnd.randrange(16), rnd.randrange(32), 1)
        return "descriptor flip q%d/%d" % (queue.qid, index)
    elif kind == "cpl":
        queue = rnd.choice(list(case.queues.values()))
        index = rnd.randrange(len(queue.jobs))
        case.write_error(queue.cr_base + 64 * (index % (1 << queue.cr_size_log)),
                         spec.RESP_SLVERR, 1)
        return "completion write error q%d slot %d" % (queue.qid, index)
    return "no injected error"


# -----------------------------------------------------------------------------
# Random program
# -----------------------------------------------------------------------------

def random_program(case, seed):
    rnd = random.Random(seed)
    program_moduli(case)
    queue_ids = rnd.sample(range(spec.NUM_QUEUES), rnd.randint(2, 4))
    plans = []
    for qid in queue_ids:
        jobs = rnd.randint(2, 5)
        dr_size_log = max(2, (jobs - 1).bit_length())
        queue = case.queue(qid, dr_size_log=dr_size_log, cr_size_log=rnd.randint(1, 3))
        result = None
        failed = False
        for number in range(jobs):
            chained = result is not None and rnd.random() < 0.3
            plan, out = random_job(case, rnd, queue, previous=result if chained else None)
            if rnd.random() < 0.08:
                spoil(plan.job, rnd)
                case.notes.append("q%d/%d spoiled" % (qid, number))
                failed = True
                plan.dead = True
            elif not chained and rnd.random() < 0.2:
                plan.job.wait_prev = True
            # a job that waits behind a rejected one retires DEPENDENCY
            if plan.job.wait_prev and failed:
                plan.dead = True
            plans.append(plan)
            result = out
        if rnd.random() < 0.5:
            split = rnd.randint(1, jobs)
            queue.doorbells = [(split, 0), (jobs, rnd.randint(50, 3000))]

    case.notes.append(inject(case, rnd, plans))
    for plan in plans:
        case.notes.append("q%d %s log_n %d slots %d steps %d units %s" % (
            plan.queue.qid, "wait" if plan.job.wait_prev else "free", plan.log_n,
            plan.job.region_slots, len(plan.job.steps), ",".join(sorted(plan.units))))

    # memory timing
    case.read_latency = (rnd.randint(1, 60), rnd.randint(60, 300))
    case.write_latency = (rnd.randint(1, 30), rnd.randint(30, 150))
    case.backpressure = tuple(rnd.choice([0, 10, 20, 40, 60]) for _ in range(5))
    case.irq = rnd.random() < 0.5
    case.retry_limit = rnd.randint(1, 3)
    case.write_retry_limit = True
    if rnd.random() < 0.3:
        case.registers = [(spec.REG_SCRUB_INTERVAL, rnd.randint(16, 512)), (spec.REG_CTRL, 1)]
    case.timeout = 1_500_000


# -----------------------------------------------------------------------------
# Directed programs
# -----------------------------------------------------------------------------

def chain_all(case, log_n, count):
    """One descriptor through every unit: LOAD, NTT, LOAD, VMU_MUL, AUT, inverse
    NTT, BCU_RESCALE, STORE, in place wherever the region is short."""
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    n = 1 << log_n
    mods = list(range(count))
    a = case.limbs(log_n, mods)
    b = case.limbs(log_n, mods)
    qs = [case.moduli[index].q for index in mods]
    block = bcu.place_block(case, bcu.rescale_constants(qs), 0, log_n)
    dst = case.out_limbs(log_n, mods[:-1])
    job = queue.job(log_n=log_n, region_slots=2 * count, window=Case.window_of(dst))
    lower, upper = 0, count
    load_a = job.load(a, slot=lower)
    forward = job.ntt(count, 0, lower, lower, upper, upper, producer=load_a)
    job.load(b, slot=upper, producer=forward, sync_whole=True)
    product = vmu.mul(job, count, 0, lower, upper, lower, barrier=True)
    moved = aut.add(job, count, 0, lower, upper, 2 * n - 1, producer=product)
    inverse = job.ntt(count, 0, upper, upper, lower, lower, inverse=True, producer=moved)
    scaled = bcu.add(job, spec.OP_BCU_RESCALE, count, 0, upper, lower, block, producer=inverse,
                     sync_whole=True)
    job.store(dst, slot=lower, producer=scaled)
    return job


def four_units(case):
    """Four queues, each running a different compute unit on long jobs, so that
    the NTT, vector, automorphism and conversion units run at once."""
    log_n = 13
    jobs = []
    for qid, unit in ((3, "ntt"), (6, "vmu"), (9, "aut"), (12, "bcu")):
        queue = case.queue(qid, dr_size_log=2, cr_size_log=1)
        for number in range(3):
            mods = [(4 * number + qid) % 14, (4 * number + qid) % 14 + 1]
            plan = JobPlan(case, random.Random(qid * 10 + number), queue, log_n)
            data = plan.load(2, mods[0])
            if unit == "ntt":
                data = plan.ntt(data, inverse=False)
                data = plan.ntt(data, inverse=True)
            elif unit == "vmu":
                other = plan.load(2, mods[0])
                out = plan.take(2)
                step = vmu.mul(plan.job, 2, mods[0], data.slot, other.slot, out, barrier=True)
                data = Data(out, 2, mods[0], step)
            elif unit == "aut":
                data = plan.automorphism(data)
                data = plan.automorphism(data)
            else:
                qs = [case.moduli[index].q for index in data.mods]
                addr = bcu.place_block(case, bcu.rescale_constants(qs), mods[0], log_n)
                out = plan.take(1)
                step = bcu.add(plan.job, spec.OP_BCU_RESCALE, 2, mods[0], data.slot, out, addr,
                               producer=data.step, sync_whole=True)
                data = Data(out, 1, mods[0], step)
            plan.finish(data)
            jobs.append(plan)
    return jobs


def wide_job(case, log_n, count):
    """The largest limb counts a region of the reduced scratchpad allows:
    LOAD, NTT in place, LOAD, VMU_ADD in place, inverse NTT in place, STORE."""
    queue = case.queue(1, dr_size_log=2, cr_size_log=2)
    mods = list(range(count))
    a = case.limbs(log_n, mods)
    b = case.limbs(log_n, mods)
    dst = case.out_limbs(log_n, mods)
    job = queue.job(log_n=log_n, region_slots=2 * count, window=Case.window_of(dst))
    load_a = job.load(a, slot=0)
    forward = job.ntt(count, 0, 0, 0, count, count, producer=load_a)
    job.load(b, slot=count, producer=forward, sync_whole=True)
    total = vmu.add(job, count, 0, 0, count, 0, barrier=True)
    inverse = job.ntt(count, 0, 0, 0, count, count, inverse=True, producer=total)
    job.store(dst, slot=0, producer=inverse)
    return job


def busy_abort(case):
    """One job whose steps do not depend on each other once its operands are in,
    so that the NTT, vector, automorphism and conversion units run at once; a
    read error on the last limb of a late LOAD aborts it while they run. Two
    other queues run beside it."""
    log_n = 12
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    plan = JobPlan(case, random.Random(7), queue, log_n)
    data = plan.load(3, 0)
    other = plan.load(3, 0)
    ntt_out = plan.take(3)
    ntt_tmp = plan.take(3)
    plan.job.ntt(3, 0, data.slot, ntt_out, ntt_tmp, barrier=True)
    vmu_out = plan.take(3)
    vmu.mul(plan.job, 3, 0, data.slot, other.slot, vmu_out)
    aut_out = plan.take(3)
    aut.add(plan.job, 3, 0, data.slot, aut_out, 5)
    qs = [case.moduli[index].q for index in range(3)]
    addr = bcu.place_block(case, bcu.rescale_constants(qs), 0, log_n)
    bcu_out = plan.take(2)
    bcu.add(plan.job, spec.OP_BCU_RESCALE, 3, 0, other.slot, bcu_out, addr)
    late = case.limbs(log_n, list(range(3, 11)))
    late_slot = plan.take(8)
    plan.job.load(late, slot=late_slot)
    outputs = [(ntt_out, 3, 0), (vmu_out, 3, 0), (aut_out, 3, 0), (bcu_out, 2, 0),
               (late_slot, 8, 3)]
    sets = []
    for slot, count, first in outputs:
        dst = case.out_limbs(log_n, list(range(first, first + count)))
        sets.append(dst)
        plan.job.store(dst, slot=slot, barrier=True)
    plan.job.window = Case.window_of(*sets)
    plan.job.region_slots = plan.slots
    case.read_error(late.limb_addr(7) + 1024 * 15 + 64 * 15, spec.RESP_SLVERR, 1)
    rnd = random.Random(11)
    for qid in (5, 10):
        side = case.queue(qid, dr_size_log=2, cr_size_log=1)
        for _ in range(3):
            random_job(case, rnd, side)
    return plan


def wrap_program(script, case, out):
    """Queues whose rings hold fewer entries than jobs: software writes each
    further descriptor once the entry it reuses has retired, then rings."""
    emit.setup(script, case)
    for queue in case.queues.values():
        if not queue.wrap:
            script.wr(spec.queue_reg(queue.qid, spec.Q_DR_TAIL), queue.tail)
    for queue in case.queues.values():
        if not queue.wrap:
            continue
        size = 1 << queue.dr_size_log
        script.wr(spec.queue_reg(queue.qid, spec.Q_DR_TAIL), size)
        for index in range(size, queue.tail):
            script.add("pollge", spec.queue_reg(queue.qid, spec.Q_DR_HEAD), index - size + 1,
                       0xFFFF)
            words = queue.jobs[index].words()
            base = queue.dr_base + (index % size) * spec.BURST_BYTES
            for beat in range(spec.BURST_BYTES // spec.BEAT_BYTES):
                script.add("memwr", base + spec.BEAT_BYTES * beat,
                           emit.beat_hex(words[16 * beat:16 * beat + 16]))
            script.wr(spec.queue_reg(queue.qid, spec.Q_DR_TAIL), index + 1)
    emit.finish(script, case, out)


def ring_wrap(case, rnd, allowed=None):
    """A two-entry descriptor ring that wraps three times beside a queue whose
    completion ring wraps; some jobs wait for their predecessor."""
    program_moduli(case)
    wrapped = case.queue(2, dr_size_log=1, cr_size_log=3)
    wrapped.wrap = True
    result = None
    for number in range(7):
        chained = result is not None and number % 3 == 2
        plan, result = random_job(case, rnd, wrapped, previous=result if chained else None,
                                  allowed=allowed)
        if number == 4:
            plan.job.wait_prev = True
    other = case.queue(9, dr_size_log=3, cr_size_log=1)
    for _ in range(4):
        random_job(case, rnd, other, allowed=allowed)
    case.program = wrap_program
    case.timeout = 1_500_000


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------

def build(variant, seed):
    if variant == "chain_64k":
        # every unit in one descriptor at 2^16 in the four slots of the reduced
        # scratchpad, the largest region there
        case = Case("stress:%s" % variant, seed)
        program_moduli(case, 2)
        chain_all(case, 16, 2)
        case.timeout = 2_000_000
    elif variant == "chain_4k":
        case = Case("stress:%s" % variant, seed)
        program_moduli(case, 4)
        chain_all(case, 12, 4)
        case.timeout = 600_000
    elif variant == "four_units":
        case = Case("stress:%s" % variant, seed)
        program_moduli(case)
        four_units(case)
        case.backpressure = (20, 20, 20, 20, 20)
        case.timeout = 1_500_000
    elif variant == "wide_4k":
        # 32 limbs in place, 64 slots: the whole reduced scratchpad
        case = Case("stress:%s" % variant, seed)
        program_moduli(case, 32)
        wide_job(case, 12, 32)
        case.timeout = 2_000_000
    elif variant == "busy_abort":
        case = Case("stress:%s" % variant, seed)
        program_moduli(case)
        busy_abort(case)
        case.timeout = 1_500_000
    elif variant == "ring_wrap":
        case = Case("stress:%s" % variant, seed)
        ring_wrap(case, random.Random(seed))
    elif variant == "ring_wrap_ntt":
        # the same ring reuse with transforms only
        case = Case("stress:%s" % variant, seed)
        ring_wrap(case, random.Random(seed), allowed=("ntt", "inverse"))
    elif variant.startswith("r"):
        case = Case("stress:%s" % variant, seed)
        random_program(case, seed)
    else:
        raise ValueError("unknown variant %s" % variant)
    return case
