# =============================================================================
# aut.py : automorphism steps, their record and validation rules
# =============================================================================

from . import arith
from . import desc
from . import spec
from . import units
from .case import ModelError

AUT_W2_FIELDS = 0x0000_FFFF
AUT_W3_FIELDS = 0x0001_FFFF


# -----------------------------------------------------------------------------
# Word map
# -----------------------------------------------------------------------------

def index_map(log_n, k):
    """Input word of every result word, OUT[j] = IN[map[j]], forward NTT order."""
    n = 1 << log_n
    rev = arith.bitrev_table(log_n)
    odd = (k * (2 * rev + 1)) % (2 * n)
    return rev[(odd - 1) // 2]


def apply(values, log_n, k):
    return values[index_map(log_n, k)]


# -----------------------------------------------------------------------------
# Step record
# -----------------------------------------------------------------------------

def record(limb_count, first_mod, slot_in, slot_out, k, producer=None, sync_whole=False,
           barrier=False):
    words = desc.step_common(spec.OP_AUT, limb_count, first_mod, producer=producer,
                             sync_whole=sync_whole, barrier=barrier)
    words[2] = (slot_in & 0xFF) | ((slot_out & 0xFF) << 8)
    words[3] = k & 0x1FFFF
    return words


def add(job, limb_count, first_mod, slot_in, slot_out, k, **common):
    """Append an automorphism step to a job; returns its step index."""
    return job.raw(record(limb_count, first_mod, slot_in, slot_out, k, **common))


def fields(words):
    return words[2] & 0xFF, (words[2] >> 8) & 0xFF, words[3] & 0x1FFFF


def reserved(words):
    return bool((words[2] & ~AUT_W2_FIELDS) or (words[3] & ~AUT_W3_FIELDS) or any(words[4:16]))


# -----------------------------------------------------------------------------
# Execution
# -----------------------------------------------------------------------------

# DETAIL check source of a scratchpad read
READ_CHECK = 1


def _read_detail(attempt):
    def detail(word):
        row, known = attempt.spad_row(word)
        return READ_CHECK << 56 | row, (0xFF << 56) | known | ((1 << 56) - 1) & ~0x7FFF
    return detail


def run(attempt, step):
    slot_in, slot_out, k = fields(step.words)
    n = attempt.n
    mapping = index_map(attempt.hdr.log_n, k)
    for limb in range(step.limb_count):
        src = (slot_in + limb) * n
        if not attempt.known[src:src + n].all():
            raise ModelError("job %#x step %d permutes scratchpad words no step wrote"
                             % (attempt.hdr.job_tag, step.index))
        attempt._read(step.index, limb, src, n, spec.UNIT_AUT, _read_detail(attempt))
        dst = (slot_out + limb) * n
        attempt.region[dst:dst + n] = attempt.region[src:src + n][mapping]
        attempt.known[dst:dst + n] = True
        attempt._wrote(dst, n)


# -----------------------------------------------------------------------------
# Validation
# -----------------------------------------------------------------------------

def _aut_steps(context):
    return [step for step in context.steps if step.opcode == spec.OP_AUT]


def rule15(context):
    slots = context.hdr.region_slots
    for step in _aut_steps(context):
        slot_in, slot_out, _ = fields(step.words)
        if max(slot_in, slot_out) + step.limb_count > slots:
            return True
    return False


def rule18(context):
    for step in _aut_steps(context):
        slot_in, slot_out, k = fields(step.words)
        if k % 2 == 0 or k >= 2 * context.n:
            return True
        count = step.limb_count
        if units.overlap((slot_in, slot_in + count), (slot_out, slot_out + count)):
            return True
    return False


units.register_step((spec.OP_AUT,), run, reserved)
units.register_rule(15, rule15)
units.register_rule(18, rule18)
