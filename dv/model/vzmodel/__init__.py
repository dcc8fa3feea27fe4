# =============================================================================
# __init__.py : Vierzon-FHE transaction-level reference model
# =============================================================================

from .case import Case, ModelError
from .emit import generate

# compute units beside the NTT register their steps and validation rules
from . import aut, bcu, vmu
