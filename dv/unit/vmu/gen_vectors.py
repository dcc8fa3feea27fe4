#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : operands and expected results for tb_vz_vmu
# =============================================================================
"""Writes the modulus table and, for every test case of tb_vz_vmu, a header,
the operand image and the expected result image as hex files for $readmemh.

Results follow the vector operations of the specification with Python
integers: sums, differences and products modulo q_i, accumulated over the
terms, the VMU_MULC constants with their Shoup companions, and the key
material in the burst order of the key stream.

Input image of a case, in order: terms A (slot d*L + i), terms B, key bursts
(burst b = (i*N/128 + c)*D + d holding K0 then K1 words 128c to 128c+127),
constant block (256 words). Expected image: OUT limbs, then OUT2 limbs.
"""

import argparse
import pathlib
import random

NUM_MODULI = 60
ROOT_ORDER_LOG = 17
ROW = 128

OPS = {"add": 0, "sub": 1, "mul": 2, "mulc": 3, "mac": 4, "mackey": 5, "chain": 6}

# name, operation, log N, limbs, terms, first modulus
# a chain case is VMU_ADD into OUT, then VMU_MULC of OUT into OUT2
CASES = [
    ("add12", "add", 12, 3, 1, 0),
    ("sub12", "sub", 12, 3, 1, 0),
    ("mul12", "mul", 12, 3, 1, 0),
    ("mulc12", "mulc", 12, 3, 1, 0),
    ("mac12", "mac", 12, 2, 3, 1),
    ("key12", "mackey", 12, 2, 2, 1),
    ("keyb12", "mackey", 12, 3, 1, 3),
    ("mulc13", "mulc", 13, 5, 1, 5),
    ("chain12", "chain", 12, 3, 1, 2),
    ("mac13", "mac", 13, 2, 2, 7),
    ("key13", "mackey", 13, 2, 3, 9),
    ("mul14", "mul", 14, 2, 1, 11),
    ("key14", "mackey", 14, 2, 2, 6),
    ("tadd16", "add", 16, 1, 1, 1),
    ("tsub16", "sub", 16, 1, 1, 2),
    ("tmul16", "mul", 16, 1, 1, 1),
    ("tmulc16", "mulc", 16, 2, 1, 1),
    ("tmac16", "mac", 16, 1, 2, 3),
    ("tkey16", "mackey", 16, 1, 1, 1),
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


def operand(rng, q, n):
    """Row 0 holds q-1, row 1 zero and one, the rest is uniform."""
    words = [rng.randrange(q) for _ in range(n)]
    words[0:ROW] = [q - 1] * ROW
    words[ROW:2 * ROW] = [(w & 1) for w in range(ROW)]
    return words


def write_hex(path, values):
    with open(path, "w") as f:
        for v in values:
            f.write("%08x\n" % v)


def build(case, qs, rng):
    name, op, log_n, limbs, terms, first = case
    n = 1 << log_n
    mods = [qs[first + i] for i in range(limbs)]
    a = [[operand(rng, mods[i], n) for i in range(limbs)] for _ in range(terms)]
    b = [[operand(rng, mods[i], n) for i in range(limbs)] for _ in range(terms)]
    k0 = [[operand(rng, mods[i], n) for i in range(limbs)] for _ in range(terms)]
    k1 = [[operand(rng, mods[i], n) for i in range(limbs)] for _ in range(terms)]
    consts = [rng.randrange(mods[i]) for i in range(limbs)]
    if limbs > 1:
        consts[1] = mods[1] - 1

    out, out2 = [], []
    for i in range(limbs):
        q = mods[i]
        if op == "add":
            out += [(x + y) % q for x, y in zip(a[0][i], b[0][i])]
        elif op == "sub":
            out += [(x - y) % q for x, y in zip(a[0][i], b[0][i])]
        elif op == "mul":
            out += [x * y % q for x, y in zip(a[0][i], b[0][i])]
        elif op == "mulc":
            out += [x * consts[i] % q for x in a[0][i]]
        elif op == "chain":
            added = [(x + y) % q for x, y in zip(a[0][i], b[0][i])]
            out += added
            out2 += [x * consts[i] % q for x in added]
        elif op == "mac":
            out += [sum(a[d][i][j] * b[d][i][j] for d in range(terms)) % q for j in range(n)]
        else:
            out += [sum(a[d][i][j] * k0[d][i][j] for d in range(terms)) % q for j in range(n)]
            out2 += [sum(a[d][i][j] * k1[d][i][j] for d in range(terms)) % q for j in range(n)]

    image = [w for d in range(terms) for i in range(limbs) for w in a[d][i]]
    if op in ("add", "sub", "mul", "mac", "chain"):
        image += [w for d in range(terms) for i in range(limbs) for w in b[d][i]]
    if op == "mackey":
        for i in range(limbs):
            for c in range(n // ROW):
                for d in range(terms):
                    image += k0[d][i][c * ROW:(c + 1) * ROW]
                    image += k1[d][i][c * ROW:(c + 1) * ROW]
    if op in ("mulc", "chain"):
        block = []
        for i in range(limbs):
            block += [consts[i], (consts[i] << 32) // mods[i]]
        image += block + [0] * (256 - len(block))

    header = [OPS[op], log_n, limbs, terms, first, len(image), len(out) + len(out2)]
    return header, image, out + out2


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("outdir")
    ap.add_argument("--seed", type=int, default=20240917)
    args = ap.parse_args()
    out = pathlib.Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)

    moduli = {i: prime_below(b) for i, b in MODULUS_BOUNDS.items()}
    assert moduli[1] == 0xFFF00001
    qs = [moduli.get(i, 0) for i in range(NUM_MODULI)]
    ks = [q.bit_length() for q in qs]
    mus = [(1 << (2 * k)) // q if q else 0 for q, k in zip(qs, ks)]
    with open(out / "mod_q.hex", "w") as f:
        f.writelines("%08x\n" % q for q in qs)
    with open(out / "mod_mu.hex", "w") as f:
        f.writelines("%09x\n" % m for m in mus)
    with open(out / "mod_k.hex", "w") as f:
        f.writelines("%02x\n" % k for k in ks)

    for case in CASES:
        header, image, expected = build(case, qs, rng)
        write_hex(out / (case[0] + "_hdr.hex"), header)
        write_hex(out / (case[0] + "_in.hex"), image)
        write_hex(out / (case[0] + "_exp.hex"), expected)
        print("%-8s %-6s log N %2d limbs %d terms %d moduli %s" %
              (case[0], case[1], case[2], case[3], case[4],
               ", ".join(hex(qs[case[5] + i]) for i in range(case[3]))))


if __name__ == "__main__":
    main()
