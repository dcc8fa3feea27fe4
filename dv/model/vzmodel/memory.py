# =============================================================================
# memory.py : sparse card memory image in 1 KiB blocks
# =============================================================================

import numpy as np

from . import spec


class Memory:
    """Word-addressed sparse memory; unwritten words read as zero."""

    def __init__(self):
        self.blocks = {}

    def copy(self):
        other = Memory()
        other.blocks = {key: value.copy() for key, value in self.blocks.items()}
        return other

    def _block(self, key, create):
        block = self.blocks.get(key)
        if block is None and create:
            block = np.zeros(spec.BURST_WORDS, dtype=np.uint32)
            self.blocks[key] = block
        return block

    def write(self, addr, words):
        if addr % 4:
            raise ValueError("unaligned write at %#x" % addr)
        words = np.asarray(words, dtype=np.uint64).astype(np.uint32)
        offset = 0
        while offset < len(words):
            key, word = divmod(addr // 4 + offset, spec.BURST_WORDS)
            count = min(len(words) - offset, spec.BURST_WORDS - word)
            self._block(key, True)[word:word + count] = words[offset:offset + count]
            offset += count

    def read(self, addr, count):
        out = np.zeros(count, dtype=np.uint32)
        offset = 0
        while offset < count:
            key, word = divmod(addr // 4 + offset, spec.BURST_WORDS)
            chunk = min(count - offset, spec.BURST_WORDS - word)
            block = self._block(key, False)
            if block is not None:
                out[offset:offset + chunk] = block[word:word + chunk]
            offset += chunk
        return out

    def beats(self):
        """(beat address, 16 words) for every beat of every stored block."""
        for key in sorted(self.blocks):
            block = self.blocks[key]
            for beat in range(spec.BURST_WORDS // spec.BEAT_WORDS):
                yield (key * spec.BURST_BYTES + beat * spec.BEAT_BYTES,
                       block[beat * spec.BEAT_WORDS:(beat + 1) * spec.BEAT_WORDS])
