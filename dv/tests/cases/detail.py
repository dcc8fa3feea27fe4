# =============================================================================
# detail.py : error records with UNIT, STEP, LIMB and DETAIL compared
# =============================================================================

import importlib.util
import os

import numpy as np

from vzmodel import Case
from vzmodel import aut
from vzmodel import bcu
from vzmodel import emit
from vzmodel import spec
from vzmodel import vmu
from vzmodel.arith import Quad, ntt_primes
from vzmodel.engine import Abort

DETAIL_ALL = (1 << 64) - 1

# region word with the double error and the bits flipped, data bits only
FLIP_WORD = 1234
TWO_BITS = (1 << 9) | (1 << 22)

# modulus whose table entry goes bad, for the STORE's limb 1 and key limb 2
STORE_BAD_MOD = 3
KEY_BAD_MOD = 5

# key ring of three key limbs at 2^12 with one digit, and the hold of the first
# key burst, far longer than the stream needs to reach key limb 2
KEY_RING_SLOTS = 6
KEY_HOLD_CYCLES = 1000

# seed word of the seed-table case
SEED_MOD = 5
SEED_WORD = 19

# check sources of forced residue errors
NTT_SECOND_COLUMN = 4
VMU_ADD_SUB = 2
AUT_WRITE = 2
BCU_SUM = 3

# fields that a forced error leaves to timing
NTT_PASS_BEAT = (0x7 << 13) | 0x3FF
VMU_ROW = 0x1FF
AUT_ROW = 0x7FFF
BCU_TERM_CHUNK = (0x3F << 16) | 0x3FF

# case families whose cases are taken whole, with every record field compared
WRAPPED = {
    "store_spad_ded": ("ecc", "spad_double"),
    "seed_ded":       ("ecc", "seed_double"),
    "mod_ded":        ("ecc", "mod_double"),
    "const_ded":      ("bcu", "const_ded_retry"),
    "ntt_residue":    ("lifecycle", "lc1_dispatch_abort"),
    "vmu_residue":    ("vmu", "residue_lane"),
    "aut_residue":    ("aut", "fault_retry"),
    "bcu_residue":    ("bcu", "lane_residue"),
    "region":         ("errors", "region"),
    "read_decerr":    ("errors", "decerr_data"),
    "cpl_write":      ("errors", "cpl_write_stop"),
    "key_slverr":     ("vmu", "key_slverr_last"),
    "key_range":      ("vmu", "key_range"),
    "key_trailer":    ("vmu", "key_trailer"),
    "key_checksum":   ("vmu", "key_checksum_once"),
    "const_slverr":   ("bcu", "const_slverr"),
    "const_trailer":  ("vmu", "const_trailer"),
}

# residue errors forced by the testbench: (check source, bits left to timing)
FORCED = {
    "ntt_residue": (NTT_SECOND_COLUMN, NTT_PASS_BEAT),
    "vmu_residue": (VMU_ADD_SUB, VMU_ROW),
    "aut_residue": (AUT_WRITE, AUT_ROW),
    "bcu_residue": (BCU_SUM, BCU_TERM_CHUNK),
}


def family(name):
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), name + ".py")
    loader = importlib.util.spec_from_file_location("vzdetail_" + name, path)
    module = importlib.util.module_from_spec(loader)
    loader.loader.exec_module(module)
    return module


def compare_all(case):
    case.check_detail = True
    for queue in case.queues.values():
        for job in queue.jobs:
            job.check_detail = True
    return case


# -----------------------------------------------------------------------------
# Scratchpad double errors read by each unit
# -----------------------------------------------------------------------------

def flip_program(src, limb, word):
    """The job is alone, so its region starts at page 0. The word is flipped
    once source limb `limb` is in the scratchpad, while the reading step still
    waits for the whole LOAD."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        beat = src.limb_addr(limb) + 4 * (word % src.n)
        script.add("wait_r", beat - beat % spec.BEAT_BYTES)
        script.add("wait_r", src.limb_addr(limb) + 4 * src.n)
        script.add("idle", 50)
        script.add("spad_flip", 0, word, TWO_BITS)
        emit.finish(script, case, out)

    return program


def spad_case(case, unit):
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    n = 1 << 12
    word = FLIP_WORD
    limb = 0

    if unit == "ntt":
        mods = list(range(8))
        src = case.limbs(12, mods)
        dst = case.out_limbs(12, mods)
        job = queue.job(log_n=12, region_slots=24, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        step = job.ntt(8, 0, 0, 8, 16, producer=load, sync_whole=True)
        job.store(dst, slot=8, producer=step)

    elif unit == "vmu":
        mods = list(range(4))
        src = case.limbs(12, mods)
        other = case.limbs(12, mods)
        dst = case.out_limbs(12, mods)
        job = queue.job(log_n=12, region_slots=12, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        job.load(other, slot=4)
        step = vmu.add(job, 4, 0, 0, 4, 8, barrier=True)
        job.store(dst, slot=8, producer=step)

    elif unit == "aut":
        mods = list(range(8))
        src = case.limbs(12, mods)
        dst = case.out_limbs(12, mods)
        job = queue.job(log_n=12, region_slots=16, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        k = int(case.rng.integers(1, n)) * 2 + 1
        step = aut.add(job, 8, 0, 0, 8, k, producer=load, sync_whole=True)
        job.store(dst, slot=8, producer=step)

    elif unit == "bcu_ext":
        # source 1 is read in the scaling pass, so LIMB is 1
        cases = family("bcu")
        cases.moduli(case, 12, 8)
        job, src, _, _ = cases.ext_job(case, queue, 4, 4)
        load = 0
        limb = 1
        word = n + FLIP_WORD

    else:
        # source 1 is first read for result limb 0, as term 1
        cases = family("bcu")
        cases.moduli(case, 12, 10)
        job, src, _ = cases.lincomb_job(case, queue, 6, 4)
        load = 0
        limb = 1
        word = n + FLIP_WORD

    job.first_page = 0
    job.spad_flip(load, word, 2)
    case.program = flip_program(src, limb, word)
    return case


# -----------------------------------------------------------------------------
# Region checks of the load and store engines
# -----------------------------------------------------------------------------

def region_case(case, engine):
    """Limb 1 of the LOAD, or limb 0 of the STORE, starts inside the region and
    runs past its end, which the check sees at the limb's first burst."""
    for index, q in enumerate(ntt_primes(12, 3)):
        case.modulus(index, q)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    src = case.limbs(12, [0, 1, 2])
    dst = case.out_limbs(12, [0, 1, 2])
    job = queue.job(log_n=12, region_slots=9, window=Case.window_of(dst))
    if engine == "load":
        job.load(src, reg=Quad(base=7 * 16 + 8, index=0, incr=16))
        step = job.ntt(3, 0, 0, 3, 6, barrier=True)
        job.store(dst, slot=3, producer=step)
    else:
        load = job.load(src, slot=0)
        step = job.ntt(3, 0, 0, 3, 6, producer=load)
        job.store(dst, reg=Quad(base=8 * 16 + 8, index=0, incr=16), producer=step,
                  sync_whole=True)
    return case


# -----------------------------------------------------------------------------
# Modulus-table double errors of the store engine and the key stream
# -----------------------------------------------------------------------------

def rewrite_program(bad):
    """The q word of modulus `bad` goes bad before the first job and is written
    again by software once that job has retired, before the second job is rung."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("mod_flip", bad, TWO_BITS)
        script.add("doorbell", 0, 1, 0)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.wr(spec.mod_reg(bad, spec.MOD_Q), case.moduli[bad].q)
        script.add("doorbell", 0, 2, 1)
        emit.finish(script, case, out)

    return program


def store_mod_case(case):
    """The LOAD names moduli 0 to 2 and the STORE 2 to 4, so modulus 3 is
    looked up only by the store engine, for the trailer of its limb 1."""
    for index, q in enumerate(ntt_primes(12, 5)):
        case.modulus(index, q)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    for _ in range(2):
        src = case.limbs(12, [0, 1, 2])
        dst = case.out_limbs(12, [2, 3, 4])
        job = queue.job(log_n=12, region_slots=3, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        job.store(dst, slot=0, producer=load)
    queue.jobs[0].bad_moduli = {STORE_BAD_MOD}
    case.program = rewrite_program(STORE_BAD_MOD)
    return case


def key_mod_job(case, queue, key_mods, load_mods):
    """Digit LOAD and result STOREs on moduli of their own, so only the key
    inner product names key_mods. Digit words are below both moduli of their
    limb, and every load modulus is above its key modulus, so that the stored
    results stay below the STORE's q."""
    n = 1 << 12
    count = len(key_mods)
    fill = [case.rng.integers(0, min(case.moduli[k].q, case.moduli[m].q), n, dtype=np.uint64)
            for k, m in zip(key_mods, load_mods)]
    digit = case.limbs(12, load_mods, fill=fill)
    keys = vmu.key_material(case, 12, key_mods, 1)
    out = case.out_limbs(12, load_mods)
    out2 = case.out_limbs(12, load_mods)
    ring = 3 * count
    job = queue.job(log_n=12, region_slots=ring + KEY_RING_SLOTS,
                    window=Case.window_of(out, out2))
    job.load(digit, slot=0)
    step = vmu.mac_key(job, keys, 0, count, 2 * count, ring, KEY_RING_SLOTS, barrier=True)
    job.store(out, slot=count, producer=step)
    job.store(out2, slot=2 * count, producer=step)
    return job, keys


def key_mod_case(case):
    """The first key burst of every attempt is held, so the vector unit still
    waits for limb 0 while the key stream runs two key limbs ahead into a ring
    of three and looks up the bad modulus of key limb 2."""
    for index, q in enumerate(ntt_primes(12, 6)):
        case.modulus(index, q)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    job, keys = key_mod_job(case, queue, [3, 4, 5], [0, 1, 2])
    job.bad_moduli = {KEY_BAD_MOD}
    job.mod_ded_unit = spec.UNIT_LOAD
    case.hold_r(keys.burst_addr(0, 0, 0), KEY_HOLD_CYCLES, count=0)
    key_mod_job(case, queue, [3, 4, 5], [0, 1, 2])
    case.program = rewrite_program(KEY_BAD_MOD)
    return case


# -----------------------------------------------------------------------------
# Scratchpad double error read by a rescale
# -----------------------------------------------------------------------------

def rescale_case(case, source):
    """Source limb `source` of a rescale of four limbs is loaded by a LOAD of
    its own, and the others once that LOAD has finished, so the word is
    flipped while the rescale still waits behind its BARRIER."""
    count = 4
    cases = family("bcu")
    qs = cases.moduli(case, 12, count)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    dst = case.out_limbs(12, list(range(count - 1)))
    addr = bcu.place_block(case, bcu.rescale_constants(qs), 0, 12)
    job = queue.job(log_n=12, region_slots=2 * count - 1, window=Case.window_of(dst))
    first = case.limbs(12, [source])
    flipped = job.load(first, slot=source)
    rest = [index for index in range(count) if index != source]
    runs = [[rest[0]]]
    for index in rest[1:]:
        if index == runs[-1][-1] + 1:
            runs[-1].append(index)
        else:
            runs.append([index])
    previous = flipped
    for run in runs:
        previous = job.load(case.limbs(12, run), slot=run[0], producer=previous,
                            sync_whole=True)
    step = bcu.add(job, spec.OP_BCU_RESCALE, count, 0, 0, count, addr, barrier=True)
    job.store(dst, slot=count, producer=step)
    job.first_page = 0
    word = source * (1 << 12) + FLIP_WORD
    job.spad_flip(flipped, word, 2)
    case.program = flip_program(first, 0, word)
    return case


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    if variant in WRAPPED:
        name, inner = WRAPPED[variant]
        case = family(name).build(inner, seed)
        case.name = "detail:%s" % variant
        if variant == "seed_ded":
            case.seed_words = {SEED_MOD: SEED_WORD}
        if variant == "store_spad_ded":
            for job in case.queues[0].jobs:
                job.first_page = 0
        if variant in FORCED:
            check, timed = FORCED[variant]
            for queue in case.queues.values():
                for job in queue.jobs:
                    forced = job.forced_abort
                    if forced is None:
                        continue
                    job.forced_abort = Abort(forced.cause, forced.step, forced.limb,
                                             unit=forced.unit, detail=check << 56,
                                             detail_mask=DETAIL_ALL & ~timed)
        return compare_all(case)

    case = Case("detail:%s" % variant, seed)
    if variant in ("ntt_spad_ded", "vmu_spad_ded", "aut_spad_ded", "bcu_ext_spad_ded",
                   "bcu_lincomb_spad_ded"):
        if not variant.startswith("bcu"):
            for index, q in enumerate(ntt_primes(12, 8)):
                case.modulus(index, q)
        spad_case(case, variant[:-len("_spad_ded")])

    elif variant in ("load_region_partial", "store_region"):
        region_case(case, "load" if variant.startswith("load") else "store")

    elif variant == "store_mod_ded":
        store_mod_case(case)

    elif variant == "key_mod_ded":
        key_mod_case(case)

    elif variant in ("bcu_rescale_ded", "bcu_rescale_last_ded"):
        # source 2 is read for result limb 2; source 3, the last, is first read
        # for result limb 0
        rescale_case(case, 3 if "last" in variant else 2)

    else:
        raise ValueError("unknown variant %s" % variant)
    return compare_all(case)
