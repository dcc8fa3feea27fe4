#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : seed tables and NTT reference vectors for tb_vz_ntt
# =============================================================================
"""Writes the modulus table, the seed tables and the input and expected
output of every test case of tb_vz_ntt into one folder, as hex files for
$readmemh. The transform is computed with galois over GF(q), independently
of the RTL's constant-geometry schedule."""

import argparse
import pathlib

import galois
import numpy as np

NUM_MODULI = 60
SEED_WORDS = 256
ROOT_ORDER_LOG = 17            # q = 1 mod 2^17 allows N up to 2^16
MAX_LOG_N = 16

# name, log N, limbs, first modulus, fill
CASES = [
    ("fwd12", 12, 1, 0, "random"),
    ("maxq12", 12, 1, 1, "qminus1"),
    ("ip13", 13, 1, 2, "random"),
    ("ip14", 14, 1, 3, "random"),
    ("ip15", 15, 1, 4, "random"),
    ("ua13", 13, 2, 5, "random"),
    ("tp16", 16, 3, 7, "random"),
    ("flt12", 12, 1, 0, "random"),
    ("ded12", 12, 1, 10, "random"),
    ("abt14", 14, 2, 11, "random"),
]

# modulus index -> upper bound of the prime (the largest prime below it
# that is 1 mod 2^17 is taken); index 1 is the largest 32-bit such prime
MODULUS_BOUNDS = {
    0: 1 << 31, 1: 1 << 32, 2: 1 << 20, 3: 1 << 28, 4: (1 << 32) - (1 << 24),
    5: 1 << 25, 6: 1 << 29, 7: (1 << 32) - (1 << 22), 8: (1 << 32) - (1 << 26),
    9: 1 << 30, 10: (1 << 30) - (1 << 24), 11: 1 << 27, 12: 1 << 26,
}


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


def prime_below(bound):
    step = 1 << ROOT_ORDER_LOG
    q = (bound - 2) // step * step + 1
    while not is_prime(q):
        q -= step
    return q


def bit_rev(x, bits):
    return int(format(x, "0%db" % bits)[::-1], 2)


class Modulus:
    def __init__(self, q):
        self.q = q
        self.k = q.bit_length()
        self.mu = (1 << (2 * self.k)) // q
        self.gf = galois.GF(q)
        gen = self.gf.primitive_element
        top = gen ** ((q - 1) >> ROOT_ORDER_LOG)   # primitive 2^17-th root
        self.h = [None] * 16
        self.h[15] = top
        for s in range(14, -1, -1):
            self.h[s] = self.h[s + 1] ** 2
        self.g = [x ** -1 for x in self.h]

    def seed_table(self):
        words = [0] * SEED_WORDS

        def prod(x, off, roots):
            r = self.gf(1)
            for b in range(5):
                if x >> b & 1:
                    if b + off >= MAX_LOG_N:
                        return 0
                    r = r * roots[b + off]
            return int(r)

        for base, roots in ((0, self.h), (128, self.g)):
            for s in range(16):
                words[base + s] = int(roots[s]) if s < MAX_LOG_N else 0
            for t, off in enumerate((0, 5, 10)):
                for x in range(32):
                    words[base + 16 + 32 * t + x] = prod(x, off, roots)
        for i, log_n in enumerate(range(12, 17)):
            words[240 + i] = int(self.gf(1 << log_n) ** -1) if log_n <= MAX_LOG_N else 0
        return words

    def forward(self, a):
        """A_j = sum_i a_i psi^((2 rev(j) + 1) i), psi = h_(L-1)."""
        n = len(a)
        log_n = n.bit_length() - 1
        psi = self.h[log_n - 1]
        twist = psi ** np.arange(n)
        b = self.gf(a) * twist
        # galois uses its own N-th root w; omega = psi^2 = w^t maps index k to t*k
        unit = self.gf.Zeros(n)
        unit[1] = 1
        w = galois.ntt(unit, modulus=self.q)[1]
        omega = int(psi ** 2)
        t, acc, w = 1, int(w), int(w)
        while acc != omega:
            acc = acc * w % self.q
            t += 1
        spec = galois.ntt(b, modulus=self.q)
        idx = np.array([(t * bit_rev(j, log_n)) % n for j in range(n)])
        return [int(x) for x in spec[idx]]


def write_hex(path, values, digits):
    with open(path, "w") as f:
        for v in values:
            f.write("%0*x\n" % (digits, v))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("outdir")
    ap.add_argument("--seed", type=int, default=20240917)
    args = ap.parse_args()
    out = pathlib.Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    moduli = {i: Modulus(prime_below(b)) for i, b in MODULUS_BOUNDS.items()}
    assert moduli[1].q == 4293918721

    qs = [moduli[i].q if i in moduli else 0 for i in range(NUM_MODULI)]
    write_hex(out / "mod_q.hex", qs, 8)
    write_hex(out / "mod_mu.hex", [moduli[i].mu if i in moduli else 0 for i in range(NUM_MODULI)], 9)
    write_hex(out / "mod_k.hex", [moduli[i].k if i in moduli else 0 for i in range(NUM_MODULI)], 2)
    seed = []
    for i in range(NUM_MODULI):
        seed += moduli[i].seed_table() if i in moduli else [0] * SEED_WORDS
    write_hex(out / "seed.hex", seed, 8)

    for name, log_n, limbs, first, fill in CASES:
        n = 1 << log_n
        ins, exps = [], []
        for limb in range(limbs):
            m = moduli[first + limb]
            if fill == "qminus1":
                a = [m.q - 1] * n
            else:
                a = [int(x) for x in rng.integers(0, m.q, n, dtype=np.int64)]
            ins += a
            exps += m.forward(a)
        write_hex(out / (name + "_in.hex"), ins, 8)
        write_hex(out / (name + "_exp.hex"), exps, 8)
        print("%-7s log N %2d limbs %d moduli %s" %
              (name, log_n, limbs, ", ".join(hex(moduli[first + l].q) for l in range(limbs))))


if __name__ == "__main__":
    main()
