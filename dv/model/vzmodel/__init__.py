# =============================================================================
# __init__.py : Vierzon-FHE transaction-level reference model
# =============================================================================

from .case import Case, ModelError
from .emit import generate

# units that register their steps and rules with the engine
from . import vmu
