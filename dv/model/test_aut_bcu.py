# =============================================================================
# test_aut_bcu.py : automorphism and basis conversion against independent math
# =============================================================================

import numpy as np

from vzmodel import arith, aut, bcu, desc, engine, ntt, spec
from vzmodel.case import Case

Q_2_17 = 0xFFF00001
RNG_UNITS = np.random.default_rng(4099)


# -----------------------------------------------------------------------------
# Automorphism
# -----------------------------------------------------------------------------

def _coefficient_automorphism(coeffs, k, q):
    """a(X^k) mod X^N + 1 with Python integers."""
    n = len(coeffs)
    out = [0] * n
    for i, value in enumerate(coeffs):
        power = i * k % (2 * n)
        if power < n:
            out[power] = (out[power] + int(value)) % q
        else:
            out[power - n] = (out[power - n] - int(value)) % q
    return out


def _odd_ks(log_n, count):
    n = 1 << log_n
    picks = [1, 2 * n - 1, 5, pow(5, 3, 2 * n), pow(5, n // 2 - 1, 2 * n), (2 * n - 1) * 25 % (2 * n)]
    picks += [int(x) | 1 for x in RNG_UNITS.integers(0, 2 * n, count)]
    return picks


def test_aut_equals_transform_of_coefficient_automorphism():
    for log_n in range(1, 9):
        q = arith.ntt_primes(log_n, 1, skip=log_n)[0]
        psi = ntt.psi_of(ntt.root_chain(q, choice=3), log_n)
        coeffs = RNG_UNITS.integers(0, q, 1 << log_n)
        evaluations = ntt.direct(coeffs, q, psi)
        for k in _odd_ks(log_n, 4):
            k %= 2 << log_n
            expected = ntt.direct(_coefficient_automorphism(coeffs, k, q), q, psi)
            assert (aut.apply(evaluations, log_n, k) == expected).all(), (log_n, k)


def test_aut_spot_checks_at_full_size():
    for log_n, q in ((12, arith.ntt_primes(12, 1)[0]), (16, Q_2_17)):
        psi = ntt.psi_of(ntt.root_chain(q, choice=5), log_n)
        coeffs = RNG_UNITS.integers(0, q, 1 << log_n)
        for k in _odd_ks(log_n, 2):
            mapping = aut.index_map(log_n, k)
            picks = [0, 1, 127, 128, (1 << log_n) - 1] + [int(j) for j in
                                                          RNG_UNITS.integers(0, 1 << log_n, 3)]
            moved = _coefficient_automorphism(coeffs, k, q)
            expected = ntt.direct(moved, q, psi, picks)
            permuted = ntt.direct(coeffs, q, psi, [int(mapping[j]) for j in picks])
            assert (permuted == expected).all(), (log_n, k)


def test_aut_whole_limb_at_4k_through_the_transform():
    log_n = 12
    q = arith.ntt_primes(log_n, 1, skip=4)[0]
    psi = ntt.psi_of(ntt.root_chain(q), log_n)
    coeffs = RNG_UNITS.integers(0, q, 1 << log_n)
    evaluations = ntt.forward(coeffs, q, psi)
    for k in (2 * (1 << log_n) - 1, pow(5, 7, 2 << log_n), 1234567 % (2 << log_n) | 1):
        moved = _coefficient_automorphism(coeffs, k, q)
        assert (aut.apply(evaluations, log_n, k) == ntt.forward(moved, q, psi)).all()


def test_aut_rows_map_to_rows():
    for log_n in range(12, 17):
        n = 1 << log_n
        for k in _odd_ks(log_n, 3):
            mapping = aut.index_map(log_n, k)
            assert sorted(mapping.tolist()) == list(range(n))
            rows = mapping.reshape(n // 128, 128) // 128
            assert (rows == rows[:, :1]).all(), (log_n, k)
            assert sorted(rows[:, 0].tolist()) == list(range(n // 128))


# -----------------------------------------------------------------------------
# Basis conversion
# -----------------------------------------------------------------------------

def _distinct_primes(count, log_n=12):
    return arith.ntt_primes(log_n, count)


def test_base_extension_against_crt():
    primes = _distinct_primes(64)
    for src_count, dst_count in ((1, 1), (1, 36), (12, 12), (12, 36), (24, 1), (24, 36)):
        src_qs = primes[:src_count]
        dst_ps = primes[src_count:src_count + dst_count]
        big_q = 1
        for q in src_qs:
            big_q *= q
        values = [0, 1, big_q - 1, big_q // 2] + [int.from_bytes(RNG_UNITS.bytes(100), "little")
                                                  % big_q for _ in range(28)]
        inputs = [np.array([x % q for x in values], dtype=np.uint64) for q in src_qs]
        consts = bcu.ext_constants(src_qs, dst_ps)
        results, scaled = bcu.convert(spec.OP_BCU_EXT, inputs, consts, src_qs, dst_ps)
        for position, x in enumerate(values):
            total = 0
            for j, q in enumerate(src_qs):
                y = (x % q) * pow(big_q // q, -1, q) % q
                assert int(scaled[j][position]) == y
                total += y * (big_q // q)
            alpha, remainder = divmod(total - x, big_q)
            assert remainder == 0 and 0 <= alpha < src_count
            for t, p in enumerate(dst_ps):
                assert int(results[t][position]) == (x + alpha * big_q) % p


def test_rescale_is_rounded_quotient():
    for count in (2, 3, 12):
        qs = arith.ntt_primes(16, count - 1, skip=1) + [Q_2_17]
        big_q = 1
        for q in qs:
            big_q *= q
        last = qs[-1]
        values = [0, big_q - 1, last // 2, last // 2 + 1, last - 1, last]
        values += [int.from_bytes(RNG_UNITS.bytes(60), "little") % big_q for _ in range(40)]
        inputs = [np.array([x % q for x in values], dtype=np.uint64) for q in qs]
        consts = bcu.rescale_constants(qs)
        results, _ = bcu.convert(spec.OP_BCU_RESCALE, inputs, consts, qs, qs[:-1])
        assert len(results) == count - 1
        for position, x in enumerate(values):
            rounded = (2 * x + last) // (2 * last)
            for i, q in enumerate(qs[:-1]):
                assert int(results[i][position]) == rounded % q, (count, x, i)


def test_rescale_of_q_minus_one_inputs():
    qs = arith.ntt_primes(16, 1, skip=1) + [Q_2_17]
    inputs = [np.full(8, q - 1, dtype=np.uint64) for q in qs]
    results, _ = bcu.convert(spec.OP_BCU_RESCALE, inputs, bcu.rescale_constants(qs), qs, qs[:-1])
    big_q = qs[0] * qs[1]
    rounded = (2 * (big_q - 1) + Q_2_17) // (2 * Q_2_17)
    assert (results[0] == rounded % qs[0]).all()


def test_lincomb_with_addends():
    primes = _distinct_primes(8)
    src_count, dst_ps = 5, primes[:3]
    table = [[int(c) for c in RNG_UNITS.integers(0, 1 << 32, src_count)] for _ in dst_ps]
    addends = [0xFFFFFFFF, 0, 12345]
    inputs = [RNG_UNITS.integers(0, 1 << 32, 16, dtype=np.uint64) for _ in range(src_count)]
    consts = bcu.lincomb_constants(table, addends)
    assert len(consts) == bcu.block_words(spec.OP_BCU_LINCOMB, len(dst_ps), src_count)
    results, _ = bcu.convert(spec.OP_BCU_LINCOMB, inputs, consts, [], dst_ps)
    for t, p in enumerate(dst_ps):
        for position in range(16):
            total = sum(int(inputs[j][position]) * table[t][j] for j in range(src_count))
            assert int(results[t][position]) == (total + addends[t]) % p


def test_constant_block_layout():
    assert bcu.block_words(spec.OP_BCU_EXT, 36, 24) == 24 + 36 * 24
    assert bcu.block_words(spec.OP_BCU_RESCALE, 12, 0) == 33
    assert bcu.block_bytes(257) == 2048 + 64 and bcu.block_bytes(256) == 1024 + 64
    case = Case("t", 21)
    case.modulus(3, Q_2_17)
    words = [Q_2_17 + 5, 7, 0xFFFFFFFF]
    addr = bcu.place_block(case, words, 3, 13)
    assert addr % 1024 == 0
    stored = case.mem.read(addr, 256)
    assert stored[:3].tolist() == [Q_2_17 + 5, 7, 0xFFFFFFFF] and not stored[3:].any()
    trailer = case.mem.read(addr + 1024, 16)
    checksum = (1 * (Q_2_17 + 5) + 2 * 7 + 3 * 0xFFFFFFFF) % Q_2_17
    assert trailer[0] == checksum and trailer[1] == 3 | (13 << 8) and not trailer[2:].any()


# -----------------------------------------------------------------------------
# Whole jobs and validation
# -----------------------------------------------------------------------------

def _convert_job(case, seed_limbs=3, targets=2):
    primes = arith.ntt_primes(12, seed_limbs + targets)
    for index, q in enumerate(primes):
        case.modulus(index, q)
    queue = case.queue(0)
    src_mods = list(range(seed_limbs))
    dst_mods = list(range(seed_limbs, seed_limbs + targets))
    src = case.limbs(12, src_mods)
    dst = case.out_limbs(12, dst_mods)
    scaled = case.out_limbs(12, src_mods)
    consts = bcu.ext_constants(primes[:seed_limbs], primes[seed_limbs:])
    addr = bcu.place_block(case, consts, seed_limbs, 12)
    job = queue.job(log_n=12, region_slots=2 * seed_limbs + targets,
                    window=Case.window_of(dst, scaled))
    load = job.load(src, slot=0)
    ext = bcu.add(job, spec.OP_BCU_EXT, targets, seed_limbs, 0, seed_limbs, addr,
                  slot_tmp=seed_limbs + targets, src_count=seed_limbs, src_mod=0,
                  producer=load, sync_whole=True)
    job.store(dst, slot=seed_limbs, producer=ext, sync_whole=True)
    job.store(scaled, slot=seed_limbs + targets, producer=ext, sync_whole=True, first_mod=0)
    return job, src, dst, scaled, addr, consts


def test_whole_job_base_extension():
    case = Case("t", 22)
    job, src, dst, scaled, _, consts = _convert_job(case)
    out = engine.Model(case).run()
    assert _status(out) == (spec.ST_OK, 1, 0)
    qs = [case.moduli[i].q for i in range(3)]
    ps = [case.moduli[i].q for i in (3, 4)]
    results, ys = bcu.convert(spec.OP_BCU_EXT, [d.astype(np.uint64) for d in src.data], consts,
                              qs, ps)
    for t in range(2):
        assert (out.final.read(dst.limb_addr(t), 4096) == results[t]).all()
    for j in range(3):
        assert (out.final.read(scaled.limb_addr(j), 4096) == ys[j]).all()


def _status(out, queue=0, index=0):
    record = out.completions[queue][index][0]
    return record[2] & 0xF, (record[2] >> 4) & 0xF, (record[2] >> 8) & 0xFF


def test_constant_block_errors():
    case = Case("t", 23)
    _, _, _, _, addr, _ = _convert_job(case)
    case.read_error(addr + 3 * 64, spec.RESP_SLVERR, 1)
    out = engine.Model(case).run()
    assert _status(out) == (spec.ST_OK, 2, spec.CAUSE_READ_SLVERR)
    record = out.completions[0][0][0]
    assert record[3] & 0xFF == spec.UNIT_LOAD | (1 << 4)

    case = Case("t", 24)
    _, _, _, _, addr, consts = _convert_job(case)
    case.flip(addr, 1, 0, 0)
    out = engine.Model(case).run()
    assert _status(out) == (spec.ST_FAULT, 3, spec.CAUSE_LOAD_CHECKSUM)

    # 3 sources to 2 targets: word 7 is C[1][1], read by result limb 1
    case = Case("t", 25)
    job, _, _, _, _, _ = _convert_job(case)
    bcu.const_flip(job, 1, 7)
    out = engine.Model(case).run()
    assert _status(out) == (spec.ST_OK, 2, spec.CAUSE_CONST_DED)
    assert (out.completions[0][0][0][3] >> 8) & 0x7F == 1
    assert out.ecc_uncorr == 1 and not out.ecc_uncorr_exact

    case = Case("t", 26)
    job, _, _, _, _, _ = _convert_job(case)
    bcu.const_flip(job, 1, 2, bits=1)
    out = engine.Model(case).run()
    assert _status(out) == (spec.ST_OK, 1, 0) and out.ecc_corr == 1


def test_constant_reader_limbs():
    class Fields:
        src_count = 4
        words = 4 + 3 * 4

    assert [bcu.reader_limb(spec.OP_BCU_EXT, Fields, w) for w in (0, 3, 4, 7, 8, 15)] == \
        [0, 3, 0, 0, 1, 2]
    Fields.words = 3 * 5
    assert [bcu.reader_limb(spec.OP_BCU_LINCOMB, Fields, w) for w in (0, 4, 5, 14)] == [0, 0, 1, 2]
    assert [bcu.reader_limb(spec.OP_BCU_RESCALE, Fields, w) for w in (0, 2, 3, 14)] == [0, 0, 1, 4]


def _aut_job(case, log_n=12, k=None):
    for index, q in enumerate(arith.ntt_primes(log_n, 2)):
        case.modulus(index, q)
    queue = case.queue(0)
    src = case.limbs(log_n, [0, 1])
    dst = case.out_limbs(log_n, [0, 1])
    job = queue.job(log_n=log_n, region_slots=4, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    step = aut.add(job, 2, 0, 0, 2, (2 << log_n) - 1 if k is None else k, producer=load)
    job.store(dst, slot=2, producer=step)
    return job, src, dst


def test_whole_job_automorphism():
    case = Case("t", 26)
    _, src, dst = _aut_job(case, k=25)
    out = engine.Model(case).run()
    assert _status(out) == (spec.ST_OK, 1, 0)
    for limb in range(2):
        expected = aut.apply(src.data[limb], 12, 25)
        assert (out.final.read(dst.limb_addr(limb), 4096) == expected).all()


def _rule(job, case, spad_words=None):
    return engine.validate(desc.Header(job.words()), case.moduli,
                           spad_words or spec.spad_words())


def test_validation_of_automorphism_steps():
    def breaks(edit, log_n=12):
        case = Case("t", 27)
        job, _, _ = _aut_job(case, log_n)
        edit(job)
        return _rule(job, case)

    assert breaks(lambda job: None) == 0
    assert breaks(lambda job: job.steps[1].__setitem__(3, 24)) == 18
    assert breaks(lambda job: job.steps[1].__setitem__(3, 2 << 12)) == 18
    assert breaks(lambda job: job.steps[1].__setitem__(3, (2 << 12) + 1)) == 18
    assert breaks(lambda job: job.steps[1].__setitem__(2, 0x0100)) == 18
    assert breaks(lambda job: job.steps[1].__setitem__(2, 0x0300)) == 15
    assert breaks(lambda job: job.steps[1].__setitem__(3, 1 << 17 | 1)) == 13
    assert breaks(lambda job: job.steps[1].__setitem__(4, 1)) == 13
    assert breaks(lambda job: job.steps[1].__setitem__(0, job.steps[1][0] & ~0xFF | 0x31)) == 6


def test_validation_of_conversion_steps():
    def breaks(edit):
        case = Case("t", 28)
        job, _, _, _, addr, _ = _convert_job(case)
        edit(job, addr)
        return _rule(job, case)

    def set_word(step, word, value):
        return lambda job, addr: job.steps[step].__setitem__(word, value)

    ext = 1
    assert breaks(lambda job, addr: None) == 0
    # region of 8 slots: input 0..3, output 3..5, temporary 5..8
    assert breaks(set_word(ext, 2, 0 | (3 << 8) | (6 << 16))) == 15
    assert breaks(set_word(ext, 4, 0x200)) == 17

    def near_top(job, addr):
        job.steps[ext][4] = 0xFFFFFC00
        job.steps[ext][5] = 0xFFFF

    assert breaks(near_top) == 17
    assert breaks(lambda job, addr: setattr(job, "window", (addr, 1))) == 17
    assert breaks(set_word(ext, 3, 0)) == 19
    assert breaks(set_word(ext, 3, 3 | (58 << 16))) == 19
    assert breaks(set_word(ext, 2, 0 | (2 << 8) | (5 << 16))) == 19
    assert breaks(set_word(ext, 2, 0 | (3 << 8) | (4 << 16))) == 19
    assert breaks(set_word(ext, 2, 0 | (3 << 8) | (2 << 16))) == 19
    assert breaks(set_word(ext, 3, 3 | (1 << 7))) == 13
    assert breaks(lambda job, addr: job.steps[ext].__setitem__(0, job.steps[ext][0] & ~(1 << 13))) == 21
    # BCU_RESCALE of one limb, and with a source count
    rescale = spec.OP_BCU_RESCALE

    def as_rescale(limbs, src_count):
        def edit(job, addr):
            job.steps[ext][0] = job.steps[ext][0] & ~0xFF | rescale
            job.steps[ext][1] = job.steps[ext][1] & ~0x7F | limbs
            job.steps[ext][2] = 0 | (4 << 8)
            job.steps[ext][3] = src_count
        return edit

    assert breaks(as_rescale(2, 0)) == 0

    def rescale_with_tmp(job, addr):
        as_rescale(2, 0)(job, addr)
        job.steps[ext][2] |= 6 << 16

    assert breaks(rescale_with_tmp) == 13
    assert breaks(as_rescale(1, 0)) == 20
    assert breaks(as_rescale(2, 1)) == 19


def test_validation_of_source_count_and_block_size():
    # 60 targets of 64 sources take 3,900 constant words, the most that rule 8
    # and a source count of at most 64 allow
    case = Case("t", 29)
    for index, q in enumerate(arith.ntt_primes(12, 60)):
        case.modulus(index, q)
    job = case.queue(0).job(log_n=12, region_slots=192)
    for sources, rule in ((64, 0), (65, 19)):
        job.steps = []
        bcu.add(job, spec.OP_BCU_LINCOMB, 60, 0, 0, 128, 1 << 40, src_count=sources)
        assert bcu.block_words(spec.OP_BCU_LINCOMB, 60, sources) == 60 * (sources + 1)
        assert _rule(job, case, spec.spad_words(spec.FULL_SPAD_ROWS)) == rule, sources
