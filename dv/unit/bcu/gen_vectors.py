#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : basis conversion reference vectors for tb_vz_bcu
# =============================================================================
"""Writes the modulus table and, for every test case of tb_vz_bcu, its step
parameters, source limbs, constant block and expected results as hex files
for $readmemh. Results follow the operation table of the specification
section "Basis conversion", computed with Python integers on NumPy arrays of
objects, independently of the unit's accumulate-and-reduce schedule."""

import argparse
import pathlib
import random

import numpy as np

NUM_MODULI = 60
SEED = 0x5EED_BC0
Q_MAX = 0xFFF00001            # largest 32-bit prime that is 1 mod 2^17

OP_EXT, OP_LINCOMB, OP_RESCALE = 0, 1, 2

# name, operation, log N, sources S, limbs (T, or L for a rescale),
# FIRST_MOD, SRC_MOD, fill
CASES = [
    ("ext_1_1", OP_EXT, 12, 1, 1, 24, 0, "random"),
    ("ext_1_12", OP_EXT, 12, 1, 12, 24, 0, "random"),
    ("ext_1_36", OP_EXT, 12, 1, 36, 24, 0, "random"),
    ("ext_12_1", OP_EXT, 12, 12, 1, 24, 0, "random"),
    ("ext_12_12", OP_EXT, 12, 12, 12, 24, 0, "random"),
    ("ext_12_36", OP_EXT, 12, 12, 36, 24, 0, "random"),
    ("ext_24_1", OP_EXT, 12, 24, 1, 24, 0, "random"),
    ("ext_24_12", OP_EXT, 12, 24, 12, 24, 0, "random"),
    ("ext_24_36", OP_EXT, 12, 24, 36, 24, 0, "random"),
    ("ext16", OP_EXT, 16, 2, 2, 24, 0, "random"),
    ("rs12q", OP_RESCALE, 12, 0, 4, 1, 0, "qminus1"),
    ("rs16q", OP_RESCALE, 16, 0, 3, 0, 0, "qminus1"),
    ("rs12", OP_RESCALE, 12, 0, 8, 40, 0, "random"),
    ("lc", OP_LINCOMB, 12, 5, 7, 30, 0, "random"),
    ("lcmax", OP_LINCOMB, 12, 64, 4, 56, 0, "max"),
    ("lcsmall", OP_LINCOMB, 13, 3, 16, 44, 0, "random"),
    ("tp", OP_LINCOMB, 13, 12, 6, 10, 0, "random"),
]

# fixed moduli: the largest 32-bit NTT prime, the smallest 17-bit primes,
# and the largest 32-bit prime
FIXED_MODULI = {1: Q_MAX, 56: 65537, 57: 131071, 58: 0xFFFFFFFB, 59: 0x7FFFFFFF}


def is_prime(n):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def moduli_table(rng):
    """Distinct primes above 2^16, every bit length from 17 to 32."""
    table = [0] * NUM_MODULI
    for index, q in FIXED_MODULI.items():
        table[index] = q
    used = set(FIXED_MODULI.values())
    for index in range(NUM_MODULI):
        if table[index]:
            continue
        bits = 17 + (index * 7) % 16
        while True:
            q = rng.randrange(1 << (bits - 1), 1 << bits) | 1
            while q < (1 << bits) and not is_prime(q):
                q += 2
            if q < (1 << bits) and q > (1 << 16) and q not in used:
                break
        table[index] = q
        used.add(q)
    return table


def barrett(q):
    k = q.bit_length()
    return (1 << (2 * k)) // q, k


def words(array):
    return [int(v) for v in np.asarray(array, dtype=object).reshape(-1)]


def limbs(rng, moduli, n, fill):
    """One limb of n words per modulus; None stands for any 32-bit word."""
    out = np.empty((len(moduli), n), dtype=object)
    for i, q in enumerate(moduli):
        bound = (1 << 32) if q is None else q
        if fill == "qminus1":
            out[i, :] = bound - 1
        elif fill == "max":
            out[i, :] = (1 << 32) - 1
        else:
            out[i, :] = [rng.randrange(bound) for _ in range(n)]
    return out


def extend(rng, mods, case):
    """BCU_EXT with the fast base extension constants."""
    _, _, log_n, count_s, count_t, first, src, fill = case
    n = 1 << log_n
    src_q = [mods[src + j] for j in range(count_s)]
    dst_p = [mods[first + t] for t in range(count_t)]
    big_q = 1
    for q in src_q:
        big_q *= q
    hat = [big_q // q for q in src_q]
    scale = [pow(h % q, -1, q) for h, q in zip(hat, src_q)]
    cross = [[h % p for h in hat] for p in dst_p]
    block = scale + [c for row in cross for c in row]

    x = limbs(rng, src_q, n, fill)
    y = np.empty_like(x)
    for j, q in enumerate(src_q):
        y[j] = (x[j] * scale[j]) % q
    out = np.empty((count_t, n), dtype=object)
    for t, p in enumerate(dst_p):
        acc = np.zeros(n, dtype=object)
        for j in range(count_s):
            acc = acc + y[j] * cross[t][j]
        out[t] = acc % p

    # the result is the source value plus a multiple of Q below S*Q
    for w in rng.sample(range(n), 8):
        value = sum(int(x[j, w]) * hat[j] * scale[j] for j in range(count_s)) % big_q
        for t, p in enumerate(dst_p):
            offsets = {(value + a * big_q) % p for a in range(count_s)}
            assert int(out[t, w]) in offsets, "base extension identity"
    return x, block, out, y


def rescale(rng, mods, case):
    """BCU_RESCALE with the constants software writes."""
    _, _, log_n, _, count_l, first, _, fill = case
    n = 1 << log_n
    q = [mods[first + i] for i in range(count_l)]
    q_last = q[-1]
    half = (q_last - 1) // 2
    block = []
    for i in range(count_l - 1):
        v = pow(q_last, -1, q[i])
        block += [v, q[i] - v, half * v % q[i]]

    x = limbs(rng, q, n, fill)
    r = (x[-1] + half) % q_last
    out = np.empty((count_l - 1, n), dtype=object)
    for i in range(count_l - 1):
        v, w, a = block[3 * i:3 * i + 3]
        out[i] = (x[i] * v + r * w + a) % q[i]
        # the same as the rounded quotient by q_last
        inv = pow(q_last, -1, q[i])
        assert (out[i] == ((x[i] + half - r) * inv) % q[i]).all(), "rescale identity"
    return x, block, out, None


def lincomb(rng, mods, case):
    """BCU_LINCOMB with any 32-bit constants and addends."""
    _, _, log_n, count_s, count_t, first, _, fill = case
    n = 1 << log_n
    dst_p = [mods[first + t] for t in range(count_t)]
    top = (1 << 32) - 1
    if fill == "max":
        coef = [[top] * count_s for _ in range(count_t)]
        addend = [top] * count_t
    else:
        coef = [[rng.randrange(1 << 32) for _ in range(count_s)] for _ in range(count_t)]
        addend = [rng.randrange(1 << 32) for _ in range(count_t)]
    block = []
    for t in range(count_t):
        block += coef[t] + [addend[t]]

    x = limbs(rng, [None] * count_s, n, fill)
    out = np.empty((count_t, n), dtype=object)
    for t, p in enumerate(dst_p):
        acc = np.full(n, addend[t], dtype=object)
        for j in range(count_s):
            acc = acc + x[j] * coef[t][j]
        out[t] = acc % p
    return x, block, out, None


def write_hex(path, values, digits=8):
    path.write_text("".join(f"{v:0{digits}x}\n" for v in values))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    args = parser.parse_args()
    out = pathlib.Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)

    rng = random.Random(SEED)
    mods = moduli_table(rng)
    write_hex(out / "mod_q.hex", mods)
    write_hex(out / "mod_mu.hex", [barrett(q)[0] for q in mods], 9)
    write_hex(out / "mod_k.hex", [barrett(q)[1] for q in mods], 2)

    builders = {OP_EXT: extend, OP_RESCALE: rescale, OP_LINCOMB: lincomb}
    for case in CASES:
        name, op, log_n, count_s, count, first, src, _ = case
        x, block, result, scaled = builders[op](rng, mods, case)
        assert len(block) <= 4096
        write_hex(out / f"{name}_cfg.hex", [op, log_n, count_s, count, first, src, len(block)])
        write_hex(out / f"{name}_in.hex", words(x))
        write_hex(out / f"{name}_const.hex", block)
        write_hex(out / f"{name}_exp.hex", words(result))
        if scaled is not None:
            write_hex(out / f"{name}_tmp.hex", words(scaled))


if __name__ == "__main__":
    main()
