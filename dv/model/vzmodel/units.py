# =============================================================================
# units.py : step handlers and validation checks of the compute units
# =============================================================================

# opcode -> handler(attempt, step), run in place of the NTT
STEPS = {}

# opcode -> reserved(words), true when a reserved field of the record is set
RESERVED = {}

# rule number -> checks(context), each true when the descriptor fails the rule
RULES = {}

# opcode -> reads(step, log_n), the memory range of key material or a
# constant block that the step streams, or None
READS = {}


def register_step(opcodes, handler, reserved):
    for opcode in opcodes:
        STEPS[opcode] = handler
        RESERVED[opcode] = reserved


def register_rule(number, check):
    RULES.setdefault(number, []).append(check)


def register_reads(opcodes, reads):
    for opcode in opcodes:
        READS[opcode] = reads


def memory_reads(step, log_n):
    reads = READS.get(step.opcode)
    return reads(step, log_n) if reads else None


class Context:
    """What a validation check sees: the header, decoded steps and moduli."""

    def __init__(self, header, steps, modulus_fails):
        self.hdr = header
        self.steps = steps
        self.modulus_fails = modulus_fails

    @property
    def n(self):
        return self.hdr.n


def overlap(a, b):
    return a[0] < a[1] and b[0] < b[1] and a[0] < b[1] and b[0] < a[1]


def run_rules(context, first):
    """The lowest registered rule from `first` on that fails, or 0."""
    for number in sorted(RULES):
        if number < first:
            continue
        if any(check(context) for check in RULES[number]):
            return number
    return 0
