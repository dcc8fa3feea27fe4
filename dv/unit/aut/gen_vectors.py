#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : automorphism reference vectors for tb_vz_aut
# =============================================================================
"""Writes the input and expected output of every test case of tb_vz_aut into
one folder, as hex files for $readmemh, with a small configuration file per
case (log N, K, limbs, first modulus).

Each limb is produced twice: from coefficients, where a(X^K) is formed on
the coefficients and transformed, and from the evaluation words with the
index formula of the specification. The two must agree. At 2^12 the
transform is also checked against its definition, evaluated point by point."""

import argparse
import pathlib

import numpy as np

ROOT_ORDER_LOG = 17            # q = 1 mod 2^17 allows N up to 2^16

# modulus index -> upper bound of the prime (the largest prime below it that
# is 1 mod 2^17); index 1 is the largest 32-bit such prime
MODULUS_BOUNDS = {
    0: 1 << 31, 1: 1 << 32, 2: 1 << 20, 3: 1 << 28, 4: (1 << 32) - (1 << 24),
    5: 1 << 25, 6: 1 << 29, 7: (1 << 32) - (1 << 22),
}

# name, log N, K (an int, or rand, neg, pow), limbs, first modulus, fill
CASES = [
    ("rand12", 12, "rand", 2, 0, "random"),
    ("neg12", 12, "neg", 2, 2, "random"),
    ("pow12", 12, "pow", 2, 4, "random"),
    ("one12", 12, 1, 1, 3, "random"),
    ("single12", 12, "rand", 1, 1, "top"),
    ("rand13", 13, "rand", 2, 5, "random"),
    ("neg13", 13, "neg", 1, 6, "random"),
    ("pow13", 13, "pow", 1, 7, "random"),
    ("rand14", 14, "rand", 2, 0, "random"),
    ("rand15", 15, "rand", 1, 3, "random"),
    ("rand16", 16, "rand", 2, 4, "random"),
    ("neg16", 16, "neg", 1, 7, "random"),
    ("pow16", 16, "pow", 1, 0, "random"),
    ("top16", 16, "rand", 1, 1, "top"),
    ("tp16", 16, "rand", 3, 2, "random"),
]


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
    return int(format(x, "0%db" % bits)[::-1], 2) if bits else 0


def generator(q):
    """Smallest generator of the multiplicative group modulo the prime q."""
    m, factors, p = q - 1, set(), 2
    while p * p <= m:
        while m % p == 0:
            factors.add(p)
            m //= p
        p += 1
    if m > 1:
        factors.add(m)
    g = 2
    while any(pow(g, (q - 1) // f, q) == 1 for f in factors):
        g += 1
    return g


class Transform:
    """Forward NTT of the specification for one modulus and size, and its
    inverse, as a radix-2 transform in NumPy (32-bit words, so every product
    fits in 64 bits)."""

    def __init__(self, q, log_n):
        self.q = q
        self.n = 1 << log_n
        self.log_n = log_n
        self.psi = pow(generator(q), (q - 1) >> (log_n + 1), q)     # primitive 2N-th root
        assert pow(self.psi, self.n, q) == q - 1
        self.rev = np.array([bit_rev(j, log_n) for j in range(self.n)])
        self.twist = self.powers(self.psi)
        self.untwist = self.powers(pow(self.psi, -1, q))

    def powers(self, x):
        out = np.ones(self.n, dtype=np.uint64)
        for i in range(1, self.n):
            out[i] = int(out[i - 1]) * x % self.q
        return out

    def dft(self, x, omega):
        """C_k = sum_i x_i omega^(ik), natural order in and out."""
        q = np.uint64(self.q)
        x = x[self.rev].copy()
        table = self.powers(omega)
        size = 2
        while size <= self.n:
            half = size // 2
            w = table[::self.n // size][:half]
            blocks = x.reshape(-1, size)
            u = blocks[:, :half].copy()
            t = blocks[:, half:] * w % q
            blocks[:, :half] = (u + t) % q
            blocks[:, half:] = (u + q - t) % q
            size *= 2
        return x

    def forward(self, a):
        """A_j = sum_i a_i psi^((2 rev(j) + 1) i)."""
        b = np.array(a, dtype=np.uint64) * self.twist % np.uint64(self.q)
        spec = self.dft(b, self.psi * self.psi % self.q)
        return [int(x) for x in spec[self.rev]]

    def inverse(self, evals):
        spec = np.zeros(self.n, dtype=np.uint64)
        spec[self.rev] = np.array(evals, dtype=np.uint64)
        omega_inv = pow(self.psi * self.psi, -1, self.q)
        b = self.dft(spec, omega_inv) * np.uint64(pow(self.n, -1, self.q)) % np.uint64(self.q)
        return [int(x) for x in b * self.untwist % np.uint64(self.q)]

    def evaluate(self, a):
        """The definition itself: a evaluated at psi^(2 rev(j) + 1), by Horner."""
        q = np.uint64(self.q)
        points = np.array([pow(self.psi, 2 * bit_rev(j, self.log_n) + 1, self.q)
                           for j in range(self.n)], dtype=np.uint64)
        acc = np.zeros(self.n, dtype=np.uint64)
        for c in reversed(a):
            acc = (acc * points + np.uint64(c)) % q
        return [int(x) for x in acc]


def automorphism_coeffs(a, k, q):
    """Coefficients of a(X^k) modulo X^N + 1."""
    n = len(a)
    b = [0] * n
    for i, x in enumerate(a):
        e = i * k % (2 * n)
        if e < n:
            b[e] = (b[e] + x) % q
        else:
            b[e - n] = (b[e - n] - x) % q
    return b


def automorphism_index(evals, k, log_n):
    """Word j of the result, from the index formula of the specification."""
    n = 1 << log_n
    out = []
    for j in range(n):
        src = bit_rev(((k * (2 * bit_rev(j, log_n) + 1)) % (2 * n) - 1) // 2, log_n)
        out.append(evals[src])
    return out


def pick_k(spec, log_n, rng):
    n2 = 2 << log_n
    if spec == "rand":
        return int(rng.integers(0, n2 // 2)) * 2 + 1
    if spec == "neg":
        return n2 - 1
    if spec == "pow":
        return pow(5, int(rng.integers(2, 1 << log_n)), n2)
    return int(spec)


def write_hex(path, values, digits):
    with open(path, "w") as f:
        for v in values:
            f.write("%0*x\n" % (digits, v))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("outdir")
    ap.add_argument("--seed", type=int, default=20240923)
    args = ap.parse_args()
    out = pathlib.Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    moduli = {i: prime_below(b) for i, b in MODULUS_BOUNDS.items()}
    assert moduli[1] == 0xFFF00001
    transforms = {}

    for name, log_n, k_spec, limbs, first, fill in CASES:
        n = 1 << log_n
        k = pick_k(k_spec, log_n, rng)
        assert k % 2 == 1 and 0 < k < 2 * n
        ins, exps = [], []
        for limb in range(limbs):
            q = moduli[first + limb]
            key = (q, log_n)
            if key not in transforms:
                transforms[key] = Transform(q, log_n)
            tr = transforms[key]
            if fill == "top":
                # evaluation words just below q, so the sums come near 2^48
                evals = [q - 1 - int(x) for x in rng.integers(0, 1 << 16, n)]
                coeffs = tr.inverse(evals)
                assert tr.forward(coeffs) == evals
            else:
                coeffs = [int(x) for x in rng.integers(0, q, n, dtype=np.int64)]
                evals = tr.forward(coeffs)
            image = automorphism_coeffs(coeffs, k, q)
            from_coeffs = tr.forward(image)
            if log_n == 12 and (tr.evaluate(coeffs) != evals or tr.evaluate(image) != from_coeffs):
                raise SystemExit("%s: transform disagrees with its definition" % name)
            from_index = automorphism_index(evals, k, log_n)
            if from_coeffs != from_index:
                raise SystemExit("%s: transform of a(X^K) and index formula disagree" % name)
            ins += evals
            exps += from_index
        write_hex(out / (name + "_in.hex"), ins, 8)
        write_hex(out / (name + "_exp.hex"), exps, 8)
        write_hex(out / (name + "_cfg.hex"), [log_n, k, limbs, first], 8)
        print("%-9s log N %2d  K %6d  limbs %d  moduli %s" %
              (name, log_n, k, limbs, ", ".join(hex(moduli[first + l]) for l in range(limbs))))


if __name__ == "__main__":
    main()
