# =============================================================================
# ntt.py : root chains, seed tables and negacyclic NTT over GF(q)
# =============================================================================

import functools

import numpy as np
import galois

from . import arith
from . import spec

CHAIN_LENGTH = 16


@functools.lru_cache(maxsize=None)
def field(q):
    return galois.GF(q)


# -----------------------------------------------------------------------------
# Root chain
# -----------------------------------------------------------------------------

def root_chain(q, choice=1):
    """h_0..h_15 with h_s a primitive 2^(s+2)-th root and h_s = h_(s+1)^2.

    Entries at or above MAX_LOG_N are None. `choice` is an odd exponent that
    picks one of the primitive roots at the top of the chain.
    """
    gf = field(q)
    _, _, max_log_n = arith.mod_constants(q)
    top = min(max_log_n, CHAIN_LENGTH)
    chain = [None] * CHAIN_LENGTH
    if top == 0:
        return chain
    if choice % 2 == 0:
        raise ValueError("root choice must be odd")
    order = 1 << (top + 1)
    root = gf.primitive_element ** (((q - 1) // order) * choice)
    chain[top - 1] = int(root)
    for s in range(top - 2, -1, -1):
        chain[s] = int(gf(chain[s + 1]) ** 2)
    return chain


def inverse_chain(q, chain):
    gf = field(q)
    return [None if h is None else int(gf(h) ** -1) for h in chain]


def _products(q, chain, offset):
    gf = field(q)
    table = []
    for x in range(32):
        value = gf(1)
        for k in range(5):
            if x >> k & 1:
                root = chain[k + offset] if k + offset < CHAIN_LENGTH else None
                if root is None:
                    value = None
                    break
                value = value * gf(root)
        table.append(0 if value is None else int(value))
    return table


def seed_table(q, chain):
    """The 256 seed words of one modulus."""
    gf = field(q)
    inv = inverse_chain(q, chain)
    words = [0] * spec.SEED_WORDS
    for base, roots in ((0, chain), (128, inv)):
        for s in range(CHAIN_LENGTH):
            words[base + s] = 0 if roots[s] is None else roots[s]
        for table_index, offset in enumerate((0, 5, 10)):
            start = base + 16 + 32 * table_index
            words[start:start + 32] = _products(q, roots, offset)
    for log_n in range(spec.LOG_N_MIN, spec.LOG_N_MAX + 1):
        words[240 + log_n - spec.LOG_N_MIN] = int(gf(1 << log_n) ** -1)
    return words


def psi_of(chain, log_n):
    psi = chain[log_n - 1]
    if psi is None:
        raise ValueError("no 2N-th root for log N %d" % log_n)
    return psi


# -----------------------------------------------------------------------------
# Transforms
# -----------------------------------------------------------------------------

def _powers(gf, base, count):
    """base^0 .. base^(count-1) by repeated doubling."""
    out = gf([1])
    step = gf(base)
    while len(out) < count:
        out = np.concatenate((out, out * step))
        step = step * step
    return out[:count]


def _cyclic(values, omega, gf):
    n = len(values)
    log_n = n.bit_length() - 1
    rev = arith.bitrev_table(log_n)
    x = values[rev]
    omega_powers = _powers(gf, omega, max(n // 2, 1))
    half = 1
    while half < n:
        twiddles = omega_powers[::n // (2 * half)]
        blocks = x.reshape(n // (2 * half), 2, half)
        upper = blocks[:, 0, :]
        lower = blocks[:, 1, :] * twiddles
        x = np.concatenate((upper + lower, upper - lower), axis=1).reshape(n)
        half *= 2
    return x


def forward(coeffs, q, psi):
    """A_j = sum_i a_i psi^((2 rev(j) + 1) i), natural input order."""
    gf = field(q)
    a = gf(np.asarray(coeffs, dtype=np.int64) % q)
    n = len(a)
    log_n = n.bit_length() - 1
    twisted = a * _powers(gf, psi, n)
    spectrum = _cyclic(twisted, int(gf(psi) ** 2), gf)
    out = spectrum[arith.bitrev_table(log_n)]
    return np.array(out, dtype=np.int64)


def inverse(values, q, psi):
    """Exact inverse of forward(), 1/N folded in."""
    gf = field(q)
    A = gf(np.asarray(values, dtype=np.int64) % q)
    n = len(A)
    log_n = n.bit_length() - 1
    spectrum = A[arith.bitrev_table(log_n)]
    psi_inv = gf(psi) ** -1
    x = _cyclic(spectrum, int(psi_inv ** 2), gf) * (gf(n) ** -1)
    out = x * _powers(gf, int(psi_inv), n)
    return np.array(out, dtype=np.int64)


def direct(coeffs, q, psi, indices=None):
    """Evaluate the polynomial at psi^(2 rev(j) + 1), independently of forward()."""
    gf = field(q)
    n = len(coeffs)
    log_n = n.bit_length() - 1
    poly = galois.Poly(list(reversed([int(c) % q for c in coeffs])), field=gf)
    if indices is None:
        indices = range(n)
    points = gf([int(gf(psi) ** (2 * arith.bitrev(j, log_n) + 1)) for j in indices])
    return np.array(poly(points), dtype=np.int64)
