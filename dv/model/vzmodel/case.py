# =============================================================================
# case.py : test-case builder for queues, jobs, moduli and memory
# =============================================================================

import numpy as np

from . import arith
from . import desc
from . import ntt
from . import spec
from .memory import Memory


class ModelError(Exception):
    """A test case that the specification gives no single outcome for."""


# -----------------------------------------------------------------------------
# Moduli and limbs
# -----------------------------------------------------------------------------

class Modulus:
    def __init__(self, index, q, choice=1, valid=True, program=True):
        if not (q & 1 and (1 << 16) < q < (1 << 32)):
            raise ModelError("modulus %d out of range" % q)
        self.index = index
        self.q = q
        self.chain = ntt.root_chain(q, choice)
        self.mu, self.k, self.max_log_n = arith.mod_constants(q)
        self.valid = valid
        self.program = program

    @property
    def table_valid(self):
        return self.valid and self.program

    def seeds(self):
        return ntt.seed_table(self.q, self.chain)


class LimbSet:
    """Limbs packed with their trailers at a fixed stride."""

    def __init__(self, addr, log_n, mods, stride=None, data=None):
        self.addr = addr
        self.log_n = log_n
        self.mods = list(mods)
        self.stride = stride or (4 * (1 << log_n) + spec.BURST_BYTES)
        self.data = data

    @property
    def n(self):
        return 1 << self.log_n

    @property
    def count(self):
        return len(self.mods)

    @property
    def end(self):
        return self.addr + self.count * self.stride

    @property
    def kib(self):
        return (self.end - self.addr) // 1024

    def limb_addr(self, limb):
        return self.addr + limb * self.stride


# -----------------------------------------------------------------------------
# Jobs and queues
# -----------------------------------------------------------------------------

class Job:
    def __init__(self, queue, tag, log_n, region_slots, wait_prev=False, wdog_budget=0,
                 window=None):
        self.queue = queue
        self.tag = tag
        self.log_n = log_n
        self.region_slots = region_slots
        self.wait_prev = wait_prev
        self.wdog_budget = wdog_budget
        self.window = window
        self.steps = []
        self.pokes = {}
        self.bad_checksum = False
        # an abort the testbench causes by a force, for the first forced_attempts
        # attempts (None: every attempt)
        self.forced_abort = None
        self.forced_attempts = None
        # the case guarantees zeros in the region, for steps that read it unloaded
        self.fresh_region = False
        self.spad_flips = []
        # moduli whose table entry holds a double error while the job runs
        self.bad_moduli = set()
        # unit that the case's timing makes look up a bad modulus first, where
        # two units read it for one step
        self.mod_ded_unit = None
        # the records compare DETAIL where the specification fixes it
        self.check_detail = False
        # first page of the job's region, where the case fixes it (a job alone)
        self.first_page = None
        # a drained attempt's writes land only after the later jobs of the
        # queue have read the window, as the case's held responses arrange
        self.late_writes = False
        # moduli that software writes valid again before the job is rung
        self.moduli_rewritten = set()

    @property
    def n(self):
        return 1 << self.log_n

    def _common(self, producer, sync_whole, barrier):
        return dict(producer=producer, sync_whole=sync_whole, barrier=barrier)

    def raw(self, words):
        self.steps.append(list(words) + [0] * (16 - len(words)))
        return len(self.steps) - 1

    def load(self, src, slot=0, first=0, count=None, producer=None, sync_whole=False,
             barrier=False, granule=0, extent=None, mem=None, reg=None, first_mod=None):
        """LOAD of src limbs [first, first+count) into slots from `slot` on."""
        count = src.count - first if count is None else count
        mem = mem or self._mem_quad(src, first, granule)
        reg = reg or self._reg_quad(slot, granule)
        if extent is None:
            extent = (src.addr, src.kib)
        first_mod = src.mods[first] if first_mod is None else first_mod
        record = desc.xfer_record(False, count, first_mod, mem, reg, granule, extent[0], extent[1],
                                  **self._common(producer, sync_whole, barrier))
        return self.raw(record)

    def store(self, dst, slot=0, first=0, count=None, producer=None, sync_whole=False,
              barrier=False, granule=0, mem=None, reg=None, first_mod=None):
        count = dst.count - first if count is None else count
        mem = mem or self._mem_quad(dst, first, granule)
        reg = reg or self._reg_quad(slot, granule)
        first_mod = dst.mods[first] if first_mod is None else first_mod
        record = desc.xfer_record(True, count, first_mod, mem, reg, granule,
                                  **self._common(producer, sync_whole, barrier))
        return self.raw(record)

    def ntt(self, count, first_mod, slot_in, slot_out, slot_tmp, slot_tmp2=0, inverse=False,
            producer=None, sync_whole=False, barrier=False):
        record = desc.ntt_record(inverse, count, first_mod, slot_in, slot_out, slot_tmp, slot_tmp2,
                                 **self._common(producer, sync_whole, barrier))
        return self.raw(record)

    def _mem_quad(self, limbs, first, granule):
        unit = 1 if granule else limbs.stride // 1024
        return arith.Quad(base=limbs.limb_addr(first), index=0, incr=unit, mode=spec.MODE_LINEAR,
                          mod_len=0xFFFFFFFF)

    def _reg_quad(self, slot, granule):
        blocks = self.n // spec.BURST_WORDS
        unit = 1 if granule else blocks
        return arith.Quad(base=slot * blocks, index=0, incr=unit, mode=spec.MODE_LINEAR,
                          mod_len=0xFFFFFFFF)

    def spad_flip(self, after_step, word, bits):
        """Flip `bits` bits (1 or 2) of region word `word` once the first attempt
        has finished step `after_step`."""
        self.spad_flips.append(SpadFlip(after_step, word, bits))

    def words(self):
        window = self.window or (0, 0)
        return desc.descriptor(self.tag, self.log_n, self.region_slots, self.steps, self.wait_prev,
                               self.wdog_budget, window[0], window[1], self.pokes,
                               self.bad_checksum)


class Queue:
    def __init__(self, case, qid, dr_size_log, cr_size_log):
        self.case = case
        self.qid = qid
        self.dr_size_log = dr_size_log
        self.cr_size_log = cr_size_log
        self.dr_base = case.alloc((1 << dr_size_log) * spec.BURST_BYTES)
        self.cr_base = case.alloc((1 << cr_size_log) * spec.BEAT_BYTES)
        self.jobs = []
        self.doorbells = None
        self.clear_stops = 0
        # ring indices before whose doorbell software clears QUEUE_FAILED
        self.failed_clears = set()
        # software reuses ring entries: descriptor i is written once entry
        # i - 2^dr_size_log has retired, so the ring may hold fewer entries than jobs
        self.wrap = False

    def job(self, tag=None, log_n=12, region_slots=1, **kwargs):
        if tag is None:
            tag = (0xA000_0000 | (self.qid << 16) | len(self.jobs))
        job = Job(self, tag, log_n, region_slots, **kwargs)
        self.jobs.append(job)
        return job

    @property
    def tail(self):
        return len(self.jobs)


# -----------------------------------------------------------------------------
# Faults the testbench injects
# -----------------------------------------------------------------------------

class Flip:
    """Flip one bit of a read beat, for the first `count` reads (0: every read)."""
    kind = "flip"

    def __init__(self, addr, word, bit, count=1):
        self.addr, self.word, self.bit, self.count = addr & ~63, word, bit, count


class ReadError:
    """Error response on the read beat at addr."""
    kind = "rerr"

    def __init__(self, addr, resp, count=1):
        self.addr, self.resp, self.count = addr & ~63, resp, count


class WriteError:
    """Error response on the B of the write burst that starts at addr."""
    kind = "berr"

    def __init__(self, addr, resp, count=1):
        self.addr, self.resp, self.count = addr, resp, count


class ReadErrorRange:
    """Error response on every read beat in [addr, high), `count` in all (0: every one).

    Read data of different IDs return in any order, so the limb whose error
    comes back first is left open."""
    kind = "rerr"

    def __init__(self, addr, high, resp, count=0):
        self.addr, self.high, self.resp, self.count = addr & ~63, high, resp, count


class SpadFlip:
    """Bits flipped in one scratchpad word of a job's region, by the testbench."""

    def __init__(self, after_step, word, bits):
        if bits not in (1, 2):
            raise ModelError("a scratchpad flip is one or two bits")
        self.after_step, self.word, self.bits = after_step, word, bits


class TimingHold:
    """Timing only: ARREADY and AWREADY low for `cycles` once the AR at addr is
    taken (readyhold), or the B of the burst at addr held until the completion
    record of (queue, ring) is acknowledged, plus `cycles` (bhold_cpl)."""

    def __init__(self, kind, addr, cycles, queue=0, ring=0):
        self.kind, self.addr, self.cycles, self.queue, self.ring = kind, addr, cycles, queue, ring
        self.count = 1


class Hold:
    """Timing only: hold the B of the write burst at addr for `cycles`
    (kind bhold), AWREADY low for `cycles` once the AW at addr shows (awhold),
    the R data of the read burst at addr for `cycles` after its AR (rhold), or
    the B of the write burst at addr for `cycles` with its data written into
    memory only when that B is taken (bdefer), or the R data (rgate) or the B
    (bgate) of the burst at addr until the host program opens its gate, for
    the first `count` bursts at addr (0: every one)."""

    def __init__(self, kind, addr, cycles, count=1):
        self.kind, self.addr, self.cycles, self.count = kind, addr, cycles, count


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------

class Case:
    MEM_START = 0x0000_00A4_1234_0000

    def __init__(self, name, seed, spad_rows=spec.SIM_SPAD_ROWS):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.spad_rows = spad_rows
        self.mem = Memory()
        self.moduli = {}
        self.queues = {}
        self.retry_limit = 2
        self.write_retry_limit = False
        self.injections = []
        # moduli whose seed table holds a double error from the start
        self.seed_faults = set()
        # seed word with the double error, by modulus, where the case knows it
        self.seed_words = {}
        # scratchpad words, as (page, word), with a double error that only the
        # scrubber reads, each found exactly once
        self.scrub_faults = []
        self.irq = False
        self.timeout = 200_000
        self.read_latency = (1, 200)
        self.write_latency = (1, 60)
        self.backpressure = (20, 20, 20, 20, 20)
        self.program = None
        self.registers = []
        # cycles a retired job may take to leave the job table
        self.idle_wait = 4000
        # records without a job compare every field that the specification fixes
        self.check_detail = False
        # software pops no fault record until every completion is in
        self.faults_unread = False
        # the jobs fault one after another, so the queue keeps the first
        # records pushed and their ring index and tag are known
        self.faults_in_order = False
        # (queue, ring index) of records that timing chooses between two forms;
        # the host checks them from the ring, so the memory compare leaves out
        # their status, cause and detail words
        self.open_records = set()
        self.next_addr = self.MEM_START
        self.notes = []

    # memory --------------------------------------------------------------

    def alloc(self, nbytes, align=4096, fill="junk"):
        addr = (self.next_addr + align - 1) // align * align
        nbytes = (nbytes + 1023) // 1024 * 1024
        self.next_addr = addr + nbytes + 4096
        if fill == "junk":
            self.mem.write(addr, self.rng.integers(0, 1 << 32, nbytes // 4, dtype=np.uint64))
        elif fill is not None:
            self.mem.write(addr, np.full(nbytes // 4, fill, dtype=np.uint64))
        return addr

    def modulus(self, index, q, **kwargs):
        mod = Modulus(index, q, **kwargs)
        self.moduli[index] = mod
        return mod

    def ntt_moduli(self, log_n, count):
        """Moduli 0 to count-1 from the NTT primes of log_n; their indices."""
        for index, q in enumerate(arith.ntt_primes(log_n, count)):
            self.modulus(index, q)
        return list(range(count))

    def limbs(self, log_n, mods, fill="random", stride=None, trailer=True, addr=None):
        """Input limbs with trailers in memory; fill is 'random', 'qm1' or a list of arrays."""
        n = 1 << log_n
        limbs = LimbSet(0, log_n, mods, stride)
        limbs.addr = self.alloc(limbs.stride * limbs.count, fill=None) if addr is None else addr
        data = []
        for limb, mod_index in enumerate(mods):
            q = self.moduli[mod_index].q
            if isinstance(fill, str) and fill == "random":
                values = self.rng.integers(0, q, n, dtype=np.uint64)
            elif isinstance(fill, str) and fill == "qm1":
                values = np.full(n, q - 1, dtype=np.uint64)
            else:
                values = np.asarray(fill[limb], dtype=np.uint64)
            data.append(values)
            self.mem.write(limbs.limb_addr(limb), values)
            if trailer:
                self.mem.write(limbs.limb_addr(limb) + 4 * n,
                               arith.trailer_words(values, q, mod_index, log_n))
        limbs.data = data
        return limbs

    def out_limbs(self, log_n, mods, stride=None, addr=None):
        """An output area for limbs, filled with junk."""
        limbs = LimbSet(0, log_n, mods, stride)
        if addr is None:
            limbs.addr = self.alloc(limbs.stride * limbs.count)
        else:
            limbs.addr = addr
            count = limbs.stride * limbs.count // 4
            self.mem.write(addr, self.rng.integers(0, 1 << 32, count, dtype=np.uint64))
        return limbs

    @staticmethod
    def window_of(*sets):
        low = min(item.addr for item in sets)
        high = max(item.end for item in sets)
        return (low, (high - low + 1023) // 1024)

    def queue(self, qid, dr_size_log=3, cr_size_log=3):
        queue = Queue(self, qid, dr_size_log, cr_size_log)
        self.queues[qid] = queue
        return queue

    # injected faults -------------------------------------------------------

    def flip(self, addr, word, bit, count=1):
        self.injections.append(Flip(addr, word, bit, count))

    def read_error(self, addr, resp=spec.RESP_SLVERR, count=1):
        self.injections.append(ReadError(addr, resp, count))

    def write_error(self, addr, resp=spec.RESP_SLVERR, count=1):
        self.injections.append(WriteError(addr, resp, count))

    def read_error_range(self, low, high, resp=spec.RESP_DECERR, count=0):
        self.injections.append(ReadErrorRange(low, high, resp, count))

    def ready_hold(self, addr, cycles):
        self.injections.append(TimingHold("readyhold", addr, cycles))

    def hold_b_until_cpl(self, addr, queue, ring, cycles):
        self.injections.append(TimingHold("bhold_cpl", addr, cycles, queue, ring))

    def hold_b(self, addr, cycles, count=1):
        self.injections.append(Hold("bhold", addr, cycles, count))

    def hold_aw(self, addr, cycles):
        self.injections.append(Hold("awhold", addr, cycles, 1))

    def hold_r(self, addr, cycles, count=1):
        self.injections.append(Hold("rhold", addr, cycles, count))

    def defer_b(self, addr, cycles, count=1):
        self.injections.append(Hold("bdefer", addr, cycles, count))

    def gate_r(self, addr, count=1):
        self.injections.append(Hold("rgate", addr, 0, count))

    def gate_b(self, addr, count=1):
        self.injections.append(Hold("bgate", addr, 0, count))

    # final image of the rings ---------------------------------------------

    def place_descriptors(self):
        for queue in self.queues.values():
            size = 1 << queue.dr_size_log
            if len(queue.jobs) > size and not queue.wrap:
                raise ModelError("queue %d holds more jobs than its ring" % queue.qid)
            for index, job in enumerate(queue.jobs[:size]):
                self.mem.write(queue.dr_base + (index % size) * spec.BURST_BYTES, job.words())
