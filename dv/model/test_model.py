#!/usr/bin/env python3
# =============================================================================
# test_model.py : reference-model checks against independent facts
# =============================================================================

import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from vzmodel import arith, desc, engine, ntt, spec  # noqa: E402
from vzmodel.case import Case  # noqa: E402
from test_aut_bcu import *  # noqa: E402,F401,F403

Q_2_17 = 0xFFF00001
RNG = np.random.default_rng(2024)


def _prime(log_n, skip=0):
    return arith.ntt_primes(log_n, 1, skip=skip)[0]


# -----------------------------------------------------------------------------
# NTT
# -----------------------------------------------------------------------------

def test_forward_equals_direct_evaluation_small():
    for log_n in range(1, 8):
        q = _prime(log_n, skip=log_n)
        chain = ntt.root_chain(q)
        psi = ntt.psi_of(chain, log_n)
        data = RNG.integers(0, q, 1 << log_n)
        assert (ntt.forward(data, q, psi) == ntt.direct(data, q, psi)).all()


def test_forward_equals_direct_evaluation_spot():
    for log_n, q in ((12, _prime(12)), (16, Q_2_17)):
        psi = ntt.psi_of(ntt.root_chain(q, choice=5), log_n)
        data = RNG.integers(0, q, 1 << log_n)
        picks = [0, 1, 2, 3, (1 << log_n) - 1] + list(RNG.integers(0, 1 << log_n, 4))
        assert (ntt.forward(data, q, psi)[picks] == ntt.direct(data, q, psi, picks)).all()


def test_direct_evaluation_by_hand():
    # N = 2: A_0 = a0 + a1*psi, A_1 = a0 + a1*psi^3, psi^2 = -1
    q = 17
    psi = 4
    assert (ntt.direct([3, 5], q, psi) == [(3 + 5 * 4) % q, (3 + 5 * 64) % q]).all()
    assert (ntt.forward([3, 5], q, psi) == [(3 + 5 * 4) % q, (3 + 5 * 64) % q]).all()


def test_inverse_after_forward_is_identity():
    for log_n in (12, 13, 14, 16):
        q = Q_2_17 if log_n == 16 else _prime(log_n, skip=3)
        psi = ntt.psi_of(ntt.root_chain(q), log_n)
        for data in (RNG.integers(0, q, 1 << log_n), np.full(1 << log_n, q - 1)):
            assert (ntt.inverse(ntt.forward(data, q, psi), q, psi) == data).all()


def test_forward_after_inverse_is_identity():
    q = _prime(13, skip=1)
    psi = ntt.psi_of(ntt.root_chain(q), 13)
    data = RNG.integers(0, q, 1 << 13)
    assert (ntt.forward(ntt.inverse(data, q, psi), q, psi) == data).all()


def test_negacyclic_convolution():
    log_n = 6
    n = 1 << log_n
    q = _prime(log_n, skip=2)
    psi = ntt.psi_of(ntt.root_chain(q), log_n)
    a = [int(x) for x in RNG.integers(0, q, n)]
    b = [int(x) for x in RNG.integers(0, q, n)]
    product = [0] * n
    for i in range(n):
        for j in range(n):
            sign = -1 if i + j >= n else 1
            product[(i + j) % n] = (product[(i + j) % n] + sign * a[i] * b[j]) % q
    pointwise = [int(x) * int(y) % q for x, y in zip(ntt.forward(a, q, psi), ntt.forward(b, q, psi))]
    assert pointwise == [int(x) for x in ntt.forward(product, q, psi)]


def test_sum_check_identity():
    # the NTT_SUM check: the evaluation words sum to N times coefficient 0
    log_n = 12
    q = _prime(log_n)
    psi = ntt.psi_of(ntt.root_chain(q), log_n)
    data = RNG.integers(0, q, 1 << log_n)
    assert int(np.sum(ntt.forward(data, q, psi).astype(object))) % q == ((1 << log_n) * int(data[0])) % q


def test_outputs_below_q_for_q_minus_one():
    psi = ntt.psi_of(ntt.root_chain(Q_2_17), 16)
    out = ntt.forward(np.full(1 << 16, Q_2_17 - 1), Q_2_17, psi)
    assert out.max() < Q_2_17 and out.min() >= 0


# -----------------------------------------------------------------------------
# Roots and seed table
# -----------------------------------------------------------------------------

def test_root_chain_orders():
    for q in (_prime(12), _prime(14, skip=1), Q_2_17):
        chain = ntt.root_chain(q, choice=3)
        _, _, max_log_n = arith.mod_constants(q)
        for s in range(16):
            if s >= max_log_n:
                assert chain[s] is None
                continue
            order = 1 << (s + 2)
            assert pow(chain[s], order // 2, q) == q - 1
            if s + 1 < 16 and chain[s + 1] is not None:
                assert pow(chain[s + 1], 2, q) == chain[s]


def test_seed_table_twiddles():
    for q, log_n in ((Q_2_17, 16), (_prime(12), 12)):
        chain = ntt.root_chain(q, choice=7)
        words = ntt.seed_table(q, chain)
        psi = ntt.psi_of(chain, log_n)
        psi_inv = pow(psi, q - 2, q)

        def product(base, r):
            value = 1
            for part in range(3):
                value = value * words[base + 32 * part + ((r >> (5 * part)) & 31)] % q
            return value

        for _ in range(200):
            s = int(RNG.integers(0, log_n))
            r = int(RNG.integers(0, 1 << s)) if s else 0
            exponent = arith.bitrev((1 << s) + r, log_n)
            assert words[s] * product(16, r) % q == pow(psi, exponent, q)
            assert words[128 + s] * product(144, r) % q == pow(psi_inv, exponent, q)
        for log in range(12, 17):
            assert words[240 + log - 12] * (1 << log) % q == 1
        assert not any(words[112:128]) and not any(words[245:256])


def test_seed_table_zero_above_max_log_n():
    q = next(q for q in arith.ntt_primes(12, 40) if (q - 1) % (1 << 14))
    words = ntt.seed_table(q, ntt.root_chain(q))
    assert arith.mod_constants(q)[2] == 12
    assert all(words[s] == 0 for s in range(12, 16))
    assert all(words[128 + s] == 0 for s in range(12, 16))
    # P(x, 10) needs h_12 for bit 2 of x
    assert words[80 + 4] == 0 and words[80 + 3] != 0
    assert words[16] == 1 and words[48] == 1 and words[80] == 1


def test_modulus_constants():
    mu, k, max_log_n = arith.mod_constants(Q_2_17)
    assert (k, max_log_n) == (32, 19)
    assert mu * Q_2_17 <= 1 << 64 < (mu + 1) * Q_2_17
    assert mu >> 32 == 1
    assert arith.mod_cfg_word(Q_2_17) == 32 | (19 << 8) | (1 << 16)
    mu, k, _ = arith.mod_constants(65537)
    assert (mu, k) == ((1 << 34) // 65537, 17)


# -----------------------------------------------------------------------------
# Checksums and records
# -----------------------------------------------------------------------------

def test_descriptor_checksum_examples():
    assert arith.desc_checksum([0] * 256) == 0
    # every word one: eight times 2^32-1, less the term of word 15
    assert arith.desc_checksum([1] * 256) == (8 * 0xFFFFFFFF - (1 << 15)) % (1 << 32)
    words = [0] * 256
    words[33] = 0x80000001
    assert arith.desc_checksum(words) == 0x00000003
    words = [0] * 256
    words[15] = 0xDEADBEEF
    words[64] = 0x12345678
    assert arith.desc_checksum(words) == 0x12345678


def test_descriptor_checksum_is_stored():
    words = desc.descriptor(0x1234, 12, 3, [desc.ntt_record(False, 1, 0, 0, 1, 2)])
    assert words[15] == arith.desc_checksum(words)
    assert desc.descriptor(0x1234, 12, 3, [desc.ntt_record(False, 1, 0, 0, 1, 2)],
                           bad_checksum=True)[15] != words[15]


def test_trailer_checksum_example():
    assert arith.limb_checksum([1, 2, 3, 4], 1_000_003) == 30
    assert arith.limb_checksum([10, 0, 0, 5], 13) == (10 + 20) % 13
    words = arith.trailer_words([0] * 4096, 97, 33, 12)
    assert words[1] == 33 | (12 << 8) and words[0] == 0 and not any(words[2:])


def test_record_layouts():
    words = desc.cpl_words(0xCAFE, 0x1234, 9, 2, 3, cause=17, rule=0, unit=2, step=4, limb=63,
                           detail=0x1_0000_0002)
    assert words[1] == 0x91234 and words[2] == 0x1132 and words[3] == 0x3F42
    assert words[4] == 2 and words[5] == 1 and not any(words[6:])
    fault = desc.fault_words(5, True, 4, unit=2, step=1, limb=7, ring_index=3, attempts=3,
                             job_tag=0xAB)
    assert fault[0] == 5 | 16 | (4 << 8) | (2 << 16) | (1 << 20) | (7 << 24)
    assert fault[1] == 3 | (3 << 16) and fault[2] == 0xAB


# -----------------------------------------------------------------------------
# Address quads
# -----------------------------------------------------------------------------

def test_quad_linear_wraps():
    quad = arith.Quad(index=0xFFFFFFF0, incr=0x20)
    quad.advance()
    assert quad.index == 0x10


def test_quad_modulo():
    quad = arith.Quad(index=2, incr=3, mode=spec.MODE_MODULO, mod_len=5)
    seen = []
    for _ in range(5):
        seen.append(quad.index)
        quad.advance()
    assert seen == [2, 0, 3, 1, 4]


def test_quad_reverse_carry():
    quad = arith.Quad(index=0x100, incr=64, mode=spec.MODE_REVERSE, rc_bits=7)
    seen = []
    for _ in range(8):
        seen.append(quad.index)
        quad.advance()
    assert seen == [0x100 + x for x in (0, 64, 32, 96, 16, 80, 48, 112)]
    # an increment of one in the top bit walks bit-reversed order
    quad = arith.Quad(index=0, incr=4, mode=spec.MODE_REVERSE, rc_bits=3)
    seen = []
    for _ in range(8):
        seen.append(quad.index)
        quad.advance()
    assert seen == [arith.bitrev(i, 3) for i in range(8)]


# -----------------------------------------------------------------------------
# Validation and whole cases
# -----------------------------------------------------------------------------

def _valid_job(case):
    q = _prime(12)
    case.modulus(0, q)
    queue = case.queue(0)
    src = case.limbs(12, [0])
    dst = case.out_limbs(12, [0])
    job = queue.job(log_n=12, region_slots=3, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    forward = job.ntt(1, 0, 0, 1, 2, producer=load)
    job.store(dst, slot=1, producer=forward)
    return job, src, dst


def _rule_of(job, case):
    return engine.validate(desc.Header(job.words()), case.moduli, spec.spad_words())


def test_validation_accepts_good_job():
    case = Case("t", 1)
    job, _, _ = _valid_job(case)
    assert _rule_of(job, case) == 0


def test_validation_rules_in_order():
    breakers = {
        1: lambda job: setattr(job, "log_n", 17),
        2: lambda job: job.pokes.__setitem__(1, 12),
        3: lambda job: setattr(job, "region_slots", 0),
        4: lambda job: job.pokes.__setitem__(2, 0x103),
        5: lambda job: setattr(job, "window", ((1 << 48) - 4096, 8)),
        6: lambda job: job.steps[1].__setitem__(0, 0x12),
        7: lambda job: job.steps[0].__setitem__(1, 0),
        8: lambda job: job.steps[0].__setitem__(1, 1 | (59 << 8)),
        9: lambda job: job.steps[1].__setitem__(0, job.steps[1][0] | (5 << 8)),
        10: lambda job: job.steps[1].__setitem__(2, 0x030100),
        11: lambda job: job.steps[1].__setitem__(2, 0x010100),
        12: lambda job: job.steps[0].__setitem__(2, spec.MODE_REVERSE << 3),
        13: lambda job: job.steps[2].__setitem__(15, 1),
        14: lambda job: job.steps[0].__setitem__(12, job.window[0] & 0xFFFFFFFF),
    }
    for rule, breaker in breakers.items():
        case = Case("t", rule)
        job, _, _ = _valid_job(case)
        if rule == 14:
            job.steps[0][13] = job.window[0] >> 32
        breaker(job)
        assert _rule_of(job, case) == rule, rule
    # two failures: the lower rule number is reported
    case = Case("t", 99)
    job, _, _ = _valid_job(case)
    breakers[13](job)
    breakers[7](job)
    assert _rule_of(job, case) == 7


def test_case_roundtrip_restores_input():
    case = Case("t", 5)
    for index, q in enumerate(arith.ntt_primes(13, 2)):
        case.modulus(index, q)
    queue = case.queue(0)
    src = case.limbs(13, [0, 1])
    back = case.out_limbs(13, [0, 1])
    job = queue.job(log_n=13, region_slots=8, window=Case.window_of(back))
    load = job.load(src, slot=0)
    forward = job.ntt(2, 0, 0, 2, 4, producer=load)
    inverse = job.ntt(2, 0, 2, 0, 4, inverse=True, producer=forward, sync_whole=True)
    job.store(back, slot=0, producer=inverse)
    out = engine.Model(case).run()
    for limb in range(2):
        stored = out.final.read(back.limb_addr(limb), 1 << 13)
        assert (stored == src.data[limb]).all()
        trailer = out.final.read(back.limb_addr(limb) + 4 * (1 << 13), 16)
        assert trailer[0] == arith.limb_checksum(src.data[limb], case.moduli[limb].q)
    assert out.completions[0][0][0][2] == (1 << 4)


def test_case_flip_retry_outcome():
    case = Case("t", 6)
    job, src, _ = _valid_job(case)
    case.flip(src.addr + 64 * 3, 2, 4, 1)
    out = engine.Model(case).run()
    record = out.completions[0][0][0]
    status, attempts, cause = record[2] & 0xF, (record[2] >> 4) & 0xF, (record[2] >> 8) & 0xFF
    assert (status, attempts) == (spec.ST_OK, 2)
    assert cause in (spec.CAUSE_LOAD_CHECKSUM, spec.CAUSE_LOAD_RANGE)
    assert out.retries == 1 and out.job_err == 1 and not out.faults


def _record_of(out, queue=0, index=0):
    record = out.completions[queue][index][0]
    return record[2] & 0xF, (record[2] >> 4) & 0xF, (record[2] >> 8) & 0xFF, (record[2] >> 16) & 0xFF


def test_read_error_range_faults_every_attempt():
    case = Case("t", 7)
    _, src, _ = _valid_job(case)
    case.read_error_range(src.addr, src.end, spec.RESP_DECERR, 0)
    out = engine.Model(case).run()
    assert _record_of(out)[:3] == (spec.ST_FAULT, 3, spec.CAUSE_READ_DECERR)
    assert out.retries == 2 and out.job_err == 3 and len(out.faults) == 1


def test_forced_abort_on_first_attempt_only():
    case = Case("t", 8)
    job, _, _ = _valid_job(case)
    job.forced_abort = engine.Abort(spec.CAUSE_RESIDUE, 1, 0, unit=spec.UNIT_NTT)
    job.forced_attempts = 1
    out = engine.Model(case).run()
    assert _record_of(out)[:3] == (spec.ST_OK, 2, spec.CAUSE_RESIDUE)
    assert out.completions[0][0][0][3] == spec.UNIT_NTT | (1 << 4)


def test_forced_abort_takes_the_faults_it_meets():
    # the forced attempt still uses up the write error, so the next job does not see it
    case = Case("t", 9)
    job, _, dst = _valid_job(case)
    job.forced_abort = engine.Abort(spec.CAUSE_DRAIN_TIMEOUT, unit=None, final=True)
    case.write_error(dst.addr, spec.RESP_SLVERR, 1)
    queue = case.queues[0]
    again = queue.job(log_n=12, region_slots=3, window=Case.window_of(dst), wait_prev=True)
    again.steps = [list(step) for step in job.steps]
    queue.failed_clears = {1}
    out = engine.Model(case).run()
    assert _record_of(out, 0, 0)[:3] == (spec.ST_FAULT, 1, spec.CAUSE_DRAIN_TIMEOUT)
    assert _record_of(out, 0, 1)[:3] == (spec.ST_OK, 1, 0)
    assert out.queue_failed == 0


def test_spad_flips():
    for bits, expected in ((1, (spec.ST_OK, 1, 0)), (2, (spec.ST_OK, 2, spec.CAUSE_SPAD_DED))):
        case = Case("t", 10 + bits)
        case.modulus(0, _prime(12))
        queue = case.queue(0)
        src = case.limbs(12, [0])
        dst = case.out_limbs(12, [0])
        job = queue.job(log_n=12, region_slots=1, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        job.store(dst, slot=0, producer=load, sync_whole=True)
        job.spad_flip(load, 100, bits)
        out = engine.Model(case).run()
        assert _record_of(out)[:3] == expected
        assert (out.ecc_corr, out.ecc_uncorr) == ((1, 0) if bits == 1 else (0, 1))
        assert (out.final.read(dst.addr, 1 << 12) == src.data[0]).all()


def test_seed_fault_clears_valid():
    case = Case("t", 12)
    job, _, _ = _valid_job(case)
    queue = case.queues[0]
    later = queue.job(log_n=12, region_slots=3, window=job.window, wait_prev=True)
    later.steps = [list(step) for step in job.steps]
    case.seed_faults = {0}
    out = engine.Model(case).run()
    assert _record_of(out, 0, 0)[:3] == (spec.ST_FAULT, 3, spec.CAUSE_SEED_DED)
    # rule 8 comes before the dependency on the faulted job
    assert _record_of(out, 0, 1) == (spec.ST_INVALID, 0, 0, 8)
    assert out.ecc_uncorr == 3 and not out.ecc_uncorr_exact
    # the case's own table is untouched, so the host still programs VALID
    assert case.moduli[0].valid


def test_fresh_region_transform():
    case = Case("t", 13)
    case.modulus(0, _prime(12))
    queue = case.queue(0)
    job = queue.job(log_n=12, region_slots=3)
    job.fresh_region = True
    job.ntt(1, 0, 0, 1, 2)
    out = engine.Model(case).run()
    assert _record_of(out)[:2] == (spec.ST_OK, 1)


# -----------------------------------------------------------------------------
# Plain runner
# -----------------------------------------------------------------------------

def main():
    tests = [(name, value) for name, value in sorted(globals().items())
             if name.startswith("test_") and callable(value)]
    passed = failed = 0
    for name, function in tests:
        try:
            function()
            passed += 1
            print("PASS %s" % name)
        except Exception:
            failed += 1
            print("FAIL %s" % name)
            traceback.print_exc()
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
