# =============================================================================
# arith.py : checksums, modulus constants and address quads
# =============================================================================

import numpy as np
import galois

from . import spec


# -----------------------------------------------------------------------------
# Bit helpers
# -----------------------------------------------------------------------------

def rotl32(value, amount):
    amount %= 32
    value &= spec.WORD_MASK
    return ((value << amount) | (value >> (32 - amount))) & spec.WORD_MASK


def bitrev(value, width):
    result = 0
    for _ in range(width):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def bitrev_table(width):
    index = np.arange(1 << width, dtype=np.int64)
    result = np.zeros_like(index)
    for bit in range(width):
        result |= ((index >> bit) & 1) << (width - 1 - bit)
    return result


def two_adic(value):
    count = 0
    while value and not value & 1:
        value >>= 1
        count += 1
    return count


# -----------------------------------------------------------------------------
# Checksums
# -----------------------------------------------------------------------------

def desc_checksum(words):
    """Descriptor checksum over the 256 words, word 15 excluded."""
    total = 0
    for index, word in enumerate(words):
        if index != 15:
            total += rotl32(int(word), index % 32)
    return total & spec.WORD_MASK


def limb_checksum(data, q):
    """Trailer checksum: sum of (j+1)*x[j] modulo q."""
    data = np.asarray(data, dtype=np.uint64)
    weights = np.arange(1, len(data) + 1, dtype=np.uint64)
    # each product is below 2^48 and the sum stays below 2^64 for N <= 2^16
    return int(np.dot(weights, data)) % q


def trailer_words(data, q, mod_index, log_n):
    words = [0] * spec.BEAT_WORDS
    words[0] = limb_checksum(data, q)
    words[1] = (mod_index & 0x3F) | ((log_n & 0x1F) << 8)
    return words


# -----------------------------------------------------------------------------
# Modulus table constants
# -----------------------------------------------------------------------------

def mod_constants(q):
    """Return (mu, k, max_log_n) for MOD_MU and MOD_CFG."""
    k = q.bit_length()
    mu = (1 << (2 * k)) // q
    max_log_n = two_adic(q - 1) - 1
    return mu, k, max_log_n


def mod_cfg_word(q, valid=True):
    _, k, max_log_n = mod_constants(q)
    return (k & 0x3F) | ((max_log_n & 0x1F) << 8) | (spec.MOD_CFG_VALID if valid else 0)


def ntt_primes(log_n, count, below=1 << 32, skip=0):
    """The largest primes below `below` with q = 1 mod 2^(log_n+1)."""
    step = 1 << (log_n + 1)
    candidate = ((below - 2) // step) * step + 1
    found = []
    while len(found) < count + skip and candidate > (1 << 16):
        if galois.is_prime(candidate):
            found.append(candidate)
        candidate -= step
    return found[skip:]


# -----------------------------------------------------------------------------
# Address quads
# -----------------------------------------------------------------------------

class Quad:
    """Base, index, increment and modifier of one address stream."""

    def __init__(self, base=0, index=0, incr=0, mode=spec.MODE_LINEAR, mod_len=0, rc_bits=0):
        self.base = base
        self.index = index & spec.WORD_MASK
        self.incr = incr & spec.WORD_MASK
        self.mode = mode
        self.mod_len = mod_len & spec.WORD_MASK
        self.rc_bits = rc_bits

    def copy(self):
        return Quad(self.base, self.index, self.incr, self.mode, self.mod_len, self.rc_bits)

    def advance(self):
        if self.mode == spec.MODE_LINEAR:
            self.index = (self.index + self.incr) & spec.WORD_MASK
        elif self.mode == spec.MODE_MODULO:
            total = self.index + self.incr
            if total >= self.mod_len:
                total -= self.mod_len
            self.index = total & spec.WORD_MASK
        elif self.mode == spec.MODE_REVERSE:
            width = self.rc_bits
            mask = (1 << width) - 1
            low = bitrev(self.index & mask, width) + bitrev(self.incr & mask, width)
            low = bitrev(low & mask, width)
            self.index = (self.index & ~mask & spec.WORD_MASK) | low
        else:
            raise ValueError("quad mode 3 has no defined behaviour")
