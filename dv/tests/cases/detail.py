# =============================================================================
# detail.py : error records with UNIT, STEP, LIMB and DETAIL compared
# =============================================================================

import importlib.util
import os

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

    else:
        raise ValueError("unknown variant %s" % variant)
    return compare_all(case)
